// ==============================================================================
// gl.f : gate-level testbench sources
// ==============================================================================

// The top-level testbench serves the netlist too. SLR_GATE_LEVEL leaves out
// the accumulator monitor's bind and report, because a flat netlist has no
// accumulator instance. The macro models stand beside the netlist, and the
// RTL checkers of slr_sim.f are left out.
+define+SLR_GATE_LEVEL
-f dv/tb/tb.f
rtl/macro/slr_fakeram_model.sv
rtl/macro/fakeram_256x64.sv
rtl/macro/fakeram_256x128.sv
rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_256x256.sv
dv/gl/gl_known_chk.sv
dv/gl/gl_bind.sv
