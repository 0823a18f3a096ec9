rtl/chk/sw_fsync_chk.sv
