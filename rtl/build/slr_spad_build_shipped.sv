// ============================================================================
// slr_spad_build_shipped.sv : build parameters, shipped SPAD build
// ============================================================================

package slr_spad_build_pkg;

  localparam int unsigned NUM_BEAMS = 16;
  localparam int unsigned MAX_BINS  = 1024;
  localparam int unsigned MIN_BINS  = 64;
  localparam int unsigned MAX_SHOTS = 1024;

endpackage
