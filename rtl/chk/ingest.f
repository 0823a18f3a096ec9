rtl/chk/sw_ingest_chk.sv
