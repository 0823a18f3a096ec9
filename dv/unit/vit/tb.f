dv/unit/vit/tb_vit.sv
