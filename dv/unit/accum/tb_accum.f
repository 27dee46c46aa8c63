dv/unit/accum/tb_accum.sv
