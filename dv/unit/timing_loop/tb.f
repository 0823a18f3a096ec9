dv/unit/timing_loop/tb_timing_loop.sv
