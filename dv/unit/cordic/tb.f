dv/unit/cordic/tb_cordic.sv
