// ==============================================================================
// gl.f : gate-level testbench sources
// ==============================================================================

+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/chk/tb_axil_chk.sv
dv/tb/chk/tb_stream_chk.sv
dv/tb/chk/tb_reset_chk.sv
dv/tb/chk/tb_bind.sv
dv/tb/tb_case.sv
dv/tb/tb_monitor.sv
rtl/macro/slr_fakeram_model.sv
rtl/macro/fakeram_256x64.sv
rtl/macro/fakeram_256x128.sv
rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_256x256.sv
dv/gl/gl_known_chk.sv
dv/gl/gl_bind.sv
dv/gl/gl_tb.sv
