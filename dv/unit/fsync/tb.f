dv/unit/fsync/tb_fsync.sv
