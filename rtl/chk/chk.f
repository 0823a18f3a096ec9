-f rtl/chk/common.f
-f rtl/chk/ingest.f
-f rtl/chk/acq.f
-f rtl/chk/demod.f
-f rtl/chk/fsync.f
-f rtl/chk/vit.f
-f rtl/chk/rs.f
-f rtl/chk/ctrl.f
-f rtl/chk/formal.f
