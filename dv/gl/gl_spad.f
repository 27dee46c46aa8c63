// ==============================================================================
// gl_spad.f : SPAD gate-level testbench sources
// ==============================================================================

// The SPAD top-level testbench serves the netlist too. SLR_GATE_LEVEL leaves
// out the binds that read interconnect signals, which a flat netlist does not
// have. The build's package file comes first on the command line, the RTL
// package is there for the testbench alone, and the RTL checkers of
// slr_spad_sim.f are left out.
+define+SLR_GATE_LEVEL
rtl/slr_spad_pkg.sv
-f dv/spad_tb/tb_spad.f
rtl/macro/fakeregfile_128x64.sv
dv/gl/gl_known_chk.sv
dv/gl/gl_spad_bind.sv
