rtl/chk/sw_axil_chk.sv
rtl/chk/sw_axis_chk.sv
rtl/chk/sw_ctrl_queue_chk.sv
rtl/chk/sw_ctrl_slots_chk.sv
rtl/chk/sw_ctrl_formatter_chk.sv
rtl/chk/sw_ctrl_window_chk.sv
rtl/chk/sw_ctrl_counters_chk.sv
