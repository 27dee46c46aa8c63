// ==============================================================================
// slr_spad.f : sources of the shipped SPAD histogrammer build
// ==============================================================================

rtl/build/slr_spad_build_shipped.sv
rtl/slr_spad_pkg.sv
rtl/slr_rst_sync.sv
rtl/slr_fifo.sv
rtl/slr_ram_1r1w.sv
rtl/slr_spad_log_table.sv
rtl/slr_spad_regs.sv
rtl/slr_spad_frame_ctrl.sv
rtl/slr_spad_frame_bin.sv
rtl/slr_spad_frame.sv
rtl/slr_spad_hist.sv
rtl/slr_spad_read.sv
rtl/slr_spad_pileup_sums.sv
rtl/slr_spad_pileup_log.sv
rtl/slr_spad_pileup_product.sv
rtl/slr_spad_pileup.sv
rtl/slr_spad_pack.sv
rtl/slr_spad_top.sv
