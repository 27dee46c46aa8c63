dv/unit/bottom/tb_bottom.sv
