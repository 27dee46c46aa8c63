// ==============================================================================
// tb_accum.f : accumulator testbench sources
// ==============================================================================

dv/unit/accum/tb_accum.sv
