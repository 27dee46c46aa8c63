rtl/build/slr_build_reduced.sv
rtl/slr_pkg.sv
rtl/slr_rst_sync.sv
rtl/slr_fifo.sv
rtl/slr_ram_sp.sv
rtl/slr_div.sv
rtl/slr_table_rd.sv
rtl/slr_capture.sv
rtl/slr_gain.sv
rtl/slr_mfilt.sv
rtl/slr_surf.sv
rtl/slr_regs.sv
rtl/slr_top.sv
