// ==============================================================================
// tb_spad_pileup.f : pile-up correction unit testbench sources
// ==============================================================================

dv/unit/spad_pileup/tb_spad_pileup.sv
