// ============================================================================
// slr_build_small.sv : build parameters, small build
// ============================================================================

package slr_build_pkg;

  localparam int unsigned NUM_CHANNELS     = 2;
  localparam int unsigned NIR_CHANNEL      = 1;
  localparam int unsigned GATE_SAMPLES     = 1024;
  localparam int unsigned MAX_SHOTS        = 16;
  localparam int unsigned SHOT_QUEUE_DEPTH = 4;

endpackage
