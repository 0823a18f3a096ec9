rtl/chk/sw_formal_fifo_chk.sv
rtl/chk/sw_formal_arbiter_chk.sv
rtl/chk/sw_formal_vit_chk.sv
rtl/chk/sw_formal_formatter_chk.sv
rtl/chk/sw_formal_ingest_chk.sv
