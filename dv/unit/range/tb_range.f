// ==============================================================================
// tb_range.f : range unit testbench sources
// ==============================================================================

dv/unit/range/tb_range_pkg.sv
dv/unit/range/tb_range.sv
