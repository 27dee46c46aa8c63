// ==============================================================================
// tb_common.f : sources shared by the top-level testbenches
// ==============================================================================

+incdir+dv/common
dv/common/tb_common_pkg.sv
dv/common/tb_reset_mirror.sv
dv/common/tb_axil_chk.sv
dv/common/tb_reset_chk.sv
dv/common/tb_stream_chk.sv
dv/common/tb_axil_if.sv
dv/common/tb_harness.sv
