// ============================================================================
// waivers.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Every waiver names the rule, the file and the reason in a comment above it.

// The synchronizer output is the asynchronous reset of the design, and its
// own flops shift synchronously by intent.
lint_off -rule SYNCASYNCNET -file "*rtl/slr_rst_sync.sv" -match "*sync_q*"

// Every build file declares the same package, slr_build_pkg, and the file
// list of a build names exactly one of them.
lint_off -rule DECLFILENAME -file "*rtl/build/slr_build_*.sv" -match "*slr_build_pkg*"

// Package constants of the record layout and the nav format that the units
// still to be built (bottom detector, range unit) will use.
lint_off -rule UNUSEDPARAM -file "*rtl/slr_pkg.sv"

// The nav stream is taken and dropped until the range unit is in the top.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slr_top.sv" -match "*s_nav_t*"
