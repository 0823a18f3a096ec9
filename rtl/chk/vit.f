rtl/chk/sw_vit_chk.sv
rtl/chk/sw_vit_acs_chk.sv
