// ==============================================================================
// slr_sim.f : simulation models of the memory macros
// ==============================================================================

rtl/macro/slr_fakeram_model.sv
rtl/macro/fakeram_256x64.sv
rtl/macro/fakeram_256x128.sv
rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_256x256.sv
rtl/chk/slr_fifo_chk.sv
rtl/chk/slr_div_chk.sv
rtl/chk/slr_sqrt_chk.sv
rtl/chk/slr_table_rd_chk.sv
rtl/chk/slr_capture_chk.sv
rtl/chk/slr_accum_chk.sv
rtl/chk/slr_gain_chk.sv
rtl/chk/slr_mfilt_chk.sv
rtl/chk/slr_surf_chk.sv
rtl/chk/slr_bottom_chk.sv
rtl/chk/slr_range_chk.sv
rtl/chk/slr_regs_chk.sv
rtl/chk/slr_ram_sp_chk.sv
