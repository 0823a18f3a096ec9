rtl/chk/sw_rs_syndrome_chk.sv
rtl/chk/sw_rs_bm_chk.sv
rtl/chk/sw_rs_chien_chk.sv
rtl/chk/sw_rs_decoder_chk.sv
