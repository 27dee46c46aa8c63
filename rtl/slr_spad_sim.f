// ==============================================================================
// slr_spad_sim.f : simulation models and checkers of the SPAD builds
// ==============================================================================

rtl/macro/fakeregfile_128x64.sv
rtl/chk/slr_fifo_chk.sv
rtl/chk/slr_spad_regs_chk.sv
rtl/chk/slr_spad_read_chk.sv
rtl/chk/slr_spad_pack_chk.sv
rtl/chk/slr_spad_frame_chk.sv
rtl/chk/slr_ram_1r1w_chk.sv
rtl/chk/slr_spad_hist_chk.sv
rtl/chk/slr_spad_pileup_chk.sv
