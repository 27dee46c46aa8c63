// ==============================================================================
// tb.f : top-level testbench sources
// ==============================================================================

-f dv/common/tb_common.f
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/chk/tb_port_chk.sv
dv/tb/chk/tb_bind.sv
dv/tb/tb_accum_mon.sv
dv/tb/tb_case.sv
dv/tb/tb_monitor.sv
dv/tb/tb_directed.sv
dv/tb/tb.sv
