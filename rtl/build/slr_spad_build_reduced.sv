// ============================================================================
// slr_spad_build_reduced.sv : build parameters, reduced SPAD build
// ============================================================================

package slr_spad_build_pkg;

  localparam int unsigned NUM_BEAMS = 2;
  localparam int unsigned MAX_BINS  = 64;
  localparam int unsigned MIN_BINS  = 8;
  localparam int unsigned MAX_SHOTS = 4;

endpackage
