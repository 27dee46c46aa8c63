// ==============================================================================
// tb_shared.f : shared module testbench sources
// ==============================================================================

rtl/slr_rst_sync.sv
rtl/slr_fifo.sv
rtl/slr_ram_sp.sv
rtl/slr_div.sv
rtl/slr_sqrt.sv
rtl/slr_table_rd.sv
rtl/macro/slr_fakeram_model.sv
rtl/macro/fakeram_256x64.sv
rtl/macro/fakeram_256x128.sv
rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_256x256.sv
rtl/chk/slr_fifo_chk.sv
rtl/chk/slr_div_chk.sv
rtl/chk/slr_sqrt_chk.sv
rtl/chk/slr_table_rd_chk.sv
rtl/chk/slr_ram_sp_chk.sv
dv/unit/shared/tb_shared_pkg.sv
dv/unit/shared/tb_shared_div.sv
dv/unit/shared/tb_shared_sqrt.sv
dv/unit/shared/tb_shared_table.sv
dv/unit/shared/tb_shared_ram.sv
dv/unit/shared/tb_shared_fifo.sv
dv/unit/shared/tb_shared_rst_sync.sv
dv/unit/shared/tb_shared.sv
