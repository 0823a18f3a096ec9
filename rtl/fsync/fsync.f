rtl/fsync/sw_uw_correlator.sv
rtl/fsync/sw_uw_angle.sv
rtl/fsync/sw_uw_reference_update.sv
rtl/fsync/sw_uw_reference.sv
rtl/fsync/sw_uw_peak.sv
rtl/fsync/sw_uw_timing.sv
rtl/fsync/sw_fsync_header.sv
rtl/fsync/sw_frame_sync.sv
