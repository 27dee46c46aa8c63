// ==============================================================================
// slr_reduced.f : sources of the reduced build for the proofs
// ==============================================================================

rtl/build/slr_build_reduced.sv
rtl/slr_pkg.sv
rtl/slr_rst_sync.sv
rtl/slr_fifo.sv
rtl/slr_ram_sp.sv
rtl/slr_div.sv
rtl/slr_sqrt.sv
rtl/slr_table_rd.sv
rtl/slr_capture_pkg.sv
rtl/slr_capture_trig.sv
rtl/slr_capture_queue.sv
rtl/slr_capture_t0.sv
rtl/slr_capture_place.sv
rtl/slr_capture_stream.sv
rtl/slr_capture.sv
rtl/slr_accum_pkg.sv
rtl/slr_accum.sv
rtl/slr_gain_noise.sv
rtl/slr_gain.sv
rtl/slr_mfilt_lane.sv
rtl/slr_mfilt.sv
rtl/slr_surf_pkg.sv
rtl/slr_surf_thr.sv
rtl/slr_surf_lane.sv
rtl/slr_surf_fit.sv
rtl/slr_surf.sv
rtl/slr_bottom_pkg.sv
rtl/slr_bottom_start.sv
rtl/slr_bottom_line.sv
rtl/slr_bottom_thr.sv
rtl/slr_bottom_resid.sv
rtl/slr_bottom_cand.sv
rtl/slr_bottom_list.sv
rtl/slr_bottom_select.sv
rtl/slr_bottom.sv
rtl/slr_range_pkg.sv
rtl/slr_range_nav.sv
rtl/slr_range_snell.sv
rtl/slr_range_depth.sv
rtl/slr_range_track.sv
rtl/slr_range.sv
rtl/slr_regs_axil.sv
rtl/slr_regs_map.sv
rtl/slr_regs_counters.sv
rtl/slr_regs_packer.sv
rtl/slr_regs.sv
rtl/slr_top.sv
