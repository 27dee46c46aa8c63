// ============================================================================
// slr_build_reduced.sv : build parameters, reduced build
// ============================================================================

package slr_build_pkg;

  localparam int unsigned NUM_CHANNELS     = 2;
  localparam int unsigned NIR_CHANNEL      = 1;
  localparam int unsigned GATE_SAMPLES     = 64;
  localparam int unsigned MAX_SHOTS        = 4;
  localparam int unsigned SHOT_QUEUE_DEPTH = 2;

endpackage
