rtl/vit/sw_vit_pkg.sv
rtl/vit/sw_vit_arbiter.sv
rtl/vit/sw_vit_scheduler.sv
rtl/vit/sw_vit_acs.sv
rtl/vit/sw_vit_soft_ring.sv
rtl/vit/sw_vit_survivor.sv
rtl/vit/sw_vit_traceback.sv
rtl/vit/sw_vit_output.sv
rtl/vit/sw_viterbi.sv
