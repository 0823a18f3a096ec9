rtl/chk/sw_vit_chk.sv
