rtl/if/sw_acq_if.sv
rtl/if/sw_byte_if.sv
rtl/if/sw_cfg_if.sv
rtl/if/sw_descriptor_if.sv
rtl/if/sw_event_if.sv
rtl/if/sw_header_if.sv
rtl/if/sw_issue_if.sv
rtl/if/sw_post_if.sv
rtl/if/sw_report_if.sv
rtl/if/sw_soft_if.sv
rtl/if/sw_symbol_if.sv
rtl/if/sw_writeback_if.sv
