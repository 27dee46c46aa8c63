// ============================================================================
// slr_build_large.sv : build parameters, large build
// ============================================================================

package slr_build_pkg;

  localparam int unsigned NUM_CHANNELS     = 8;
  localparam int unsigned NIR_CHANNEL      = 7;
  localparam int unsigned GATE_SAMPLES     = 2048;
  localparam int unsigned MAX_SHOTS        = 64;
  localparam int unsigned SHOT_QUEUE_DEPTH = 8;

endpackage
