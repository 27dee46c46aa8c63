// ============================================================================
// slr_surf_pkg.sv : surface detector widths and lane peak
// ============================================================================

package slr_surf_pkg;

  import slr_pkg::*;

  // --------------------------------------------------------------------------
  // Threshold
  // --------------------------------------------------------------------------

  // Both threshold products drop 12 fraction bits
  localparam int unsigned THR_SHIFT = 12;
  localparam int unsigned NOISE_GAIN_W = LANE_NOISE_W + GAIN_W - THR_SHIFT;
  localparam int unsigned THR_W = NOISE_GAIN_W + FACTOR_W - THR_SHIFT;
  localparam int unsigned THR_STAGES = 5;

  // --------------------------------------------------------------------------
  // Search and fit
  // --------------------------------------------------------------------------

  localparam int unsigned SLOT_W = $clog2(BEAT_SAMPLES);
  localparam int unsigned LANE_IDX_W = $clog2(NUM_LANES);
  localparam int unsigned FRAC_LIMIT = 128;
  localparam int unsigned DIV_DIVIDEND_W = FILT_W + FRAC_W;
  localparam int unsigned DIV_DIVISOR_W = FILT_W + 2;
  localparam int unsigned DIV_QUOTIENT_W = FRAC_W;

  // Lane search result, held from the end of the gate to the next gate
  typedef struct packed {
    logic                     found;
    logic [GATE_BIN_W-1:0]    start;
    logic [GATE_BIN_W-1:0]    bin;
    logic signed [FILT_W-1:0] left;
    logic signed [FILT_W-1:0] peak;
    logic signed [FILT_W-1:0] right;
    logic [WIDTH_W-1:0]       width;
    logic                     clipped;
  } surf_peak_t;

endpackage
