rtl/pkg/sw_pkg.sv
rtl/pkg/sw_demod_pkg.sv
rtl/pkg/sw_fsync_pkg.sv
rtl/pkg/sw_ctx_pkg.sv
-f rtl/if/if.f
-f rtl/common/common.f
-f rtl/ingest/ingest.f
-f rtl/acq/acq.f
-f rtl/demod/demod.f
-f rtl/fsync/fsync.f
-f rtl/vit/vit.f
-f rtl/rs/rs.f
-f rtl/ctrl/ctrl.f
rtl/top/sw_bdm_top.sv
