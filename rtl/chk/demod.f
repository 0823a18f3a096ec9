rtl/chk/sw_demod_chk.sv
