rtl/ctrl/sw_ctrl_pkg.sv
rtl/ctrl/sw_axil_regs.sv
rtl/ctrl/sw_channel_regs.sv
rtl/ctrl/sw_window_regs.sv
rtl/ctrl/sw_pps.sv
rtl/ctrl/sw_counters.sv
rtl/ctrl/sw_descriptor_store.sv
rtl/ctrl/sw_report_queue.sv
rtl/ctrl/sw_report_formatter.sv
rtl/ctrl/sw_control.sv
