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
  localparam int unsigned NOISE_SLICE_W = 4;
  localparam int unsigned FACTOR_SLICE_W = 8;
  localparam int unsigned NOISE_GAIN_W = LANE_NOISE_W + GAIN_W - THR_SHIFT;
  localparam int unsigned THR_W = NOISE_GAIN_W + FACTOR_W - THR_SHIFT;
  localparam int unsigned THR_STAGES = 5;

  // --------------------------------------------------------------------------
  // Search and fit
  // --------------------------------------------------------------------------

  localparam int unsigned SLOT_W = $clog2(BEAT_SAMPLES);
  localparam int unsigned LANE_IDX_W = $clog2(NUM_LANES);
  localparam int unsigned FRAC_LIMIT = 128;
  localparam int unsigned GREEN_FRAC_LIMIT = 255;
  localparam int unsigned DIV_DIVIDEND_W = FILT_W + 1 + FRAC_W;
  localparam int unsigned DIV_DIVISOR_W = FILT_W + 2;
  localparam int unsigned DIV_QUOTIENT_W = FRAC_W;

  // Green tail correction floor(w y(m + d) / 256), with the weight w and the
  // distance d of GREEN_TAIL. The lane keeps w y(m + d) as tail_scaled.
  localparam int unsigned TAIL_WAIT_MAX = (BEAT_SAMPLES - 1 + (1 << TAIL_DISTANCE_W) - 1)
                                          / BEAT_SAMPLES;
  localparam int unsigned TAIL_SHIFT = TAIL_WEIGHT_W;
  localparam int unsigned TAIL_W = FILT_W + TAIL_WEIGHT_W + 1;

  // A peak below EDGE_LOW_BIN, or above S less the NIR gap, has a fit that
  // reads a bin whose filter input leaves the gate. The green fit also
  // reads bin m + d, which is outside when above EDGE_LAST_BIN.
  localparam int unsigned EDGE_LOW_BIN = 12;
  localparam int unsigned NIR_EDGE_HIGH_GAP = 14;
  localparam int unsigned EDGE_LAST_BIN = GATE_SAMPLES - 13;

  // Lane search result, held from the end of the gate to the next gate
  typedef struct packed {
    logic                     found;
    logic [GATE_BIN_W-1:0]    start;
    logic [GATE_BIN_W-1:0]    bin;
    logic signed [FILT_W-1:0] left;
    logic signed [FILT_W-1:0] peak;
    logic signed [FILT_W-1:0] right;
    logic signed [TAIL_W-1:0] tail_scaled;
    logic [WIDTH_W-1:0]       width;
    logic                     clipped;
  } surf_peak_t;

endpackage
