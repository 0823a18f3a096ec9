+incdir+dv/tb
dv/tb/tb_dut_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_protocol_chk.sv
dv/tb/tb_top.sv
