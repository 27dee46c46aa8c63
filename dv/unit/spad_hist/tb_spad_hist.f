// ==============================================================================
// tb_spad_hist.f : histogram memory unit testbench sources
// ==============================================================================

dv/unit/spad_hist/tb_spad_hist.sv
