dv/unit/rs/tb_rs.sv
