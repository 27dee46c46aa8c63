// ==============================================================================
// tb_bottom.f : bottom detector testbench sources
// ==============================================================================

dv/unit/bottom/tb_bottom.sv
