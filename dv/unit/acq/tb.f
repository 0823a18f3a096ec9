dv/unit/acq/tb_acq_scenario.sv
dv/unit/acq/tb_acq.sv
