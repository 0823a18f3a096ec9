rtl/common/sw_ram_sp.sv
rtl/common/sw_ram_1r1w.sv
rtl/common/sw_sync.sv
rtl/common/sw_fifo.sv
rtl/common/sw_divider.sv
rtl/common/sw_multiplier.sv
