+incdir+dv/tb
dv/tb/tb_dut_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_model_check.sv
