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

// The table size is part of the package's record of the design, and the
// table reader keeps its own copy of it.
lint_off -rule UNUSEDPARAM -file "*rtl/slr_pkg.sv" -match "*TABLE_ENTRIES*"

// Every SPAD build file declares the same package, slr_spad_build_pkg, and
// the file list of a build names exactly one of them.
lint_off -rule DECLFILENAME -file "*rtl/build/slr_spad_build_*.sv" -match "*slr_spad_build_pkg*"
