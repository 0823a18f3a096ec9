dv/unit/demod/tb_demod.sv
