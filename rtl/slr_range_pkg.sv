// ============================================================================
// slr_range_pkg.sv : range unit widths and constants
// ============================================================================

package slr_range_pkg;

  import slr_pkg::*;

  // --------------------------------------------------------------------------
  // Nav beats
  // --------------------------------------------------------------------------

  localparam int unsigned NAV_COUNT_W = $clog2(NAV_FIFO_DEPTH + 1);

  typedef struct packed {
    logic signed [SINE_W-1:0] sine;
    logic [TAG_W-1:0]         tag;
  } nav_beat_t;

  // --------------------------------------------------------------------------
  // Snell terms
  // --------------------------------------------------------------------------

  // In-water sine and cosine, Q1.18. The cosine reaches 2^18 at normal
  // incidence, so it takes one bit more than the sine.
  localparam int unsigned TRIG_FRAC_W = 18;
  localparam int unsigned WATER_SIN_W = TRIG_FRAC_W;
  localparam int unsigned WATER_COS_W = TRIG_FRAC_W + 1;
  localparam int unsigned SINE_MAG_W = SINE_W;
  localparam int unsigned BEAM_FRAC_W = SINE_W - 1;
  localparam int unsigned INDEX_FRAC_W = 22;

  // The root of 4 (1 - sin^2) carries one fraction bit below the cosine, for
  // the rounding. Its radicand 2^38 - 4 sin^2 is held at an even width.
  localparam int unsigned ROOT_W = WATER_COS_W + 1;
  localparam int unsigned RADICAND_W = 2 * ROOT_W;
  localparam logic [RADICAND_W-1:0] RADICAND_ONE = RADICAND_W'(1) << (2 * (TRIG_FRAC_W + 1));

  // Millimetres per sample, Q.14, round(2^14 c / (2 x 1.536 GHz)), and the
  // path constant scaled to the index fraction
  localparam longint unsigned PATH_SCALE = 1_598_893;
  localparam longint unsigned PATH_CONSTANT = PATH_SCALE << (INDEX_FRAC_W - 14);
  localparam int unsigned PATH_CONSTANT_W = $clog2(PATH_CONSTANT + 1);

  // Index constant divider. Its quotient is wide enough for PATH_CONSTANT / 1.
  localparam int unsigned CONSTANT_QUOTIENT_W = PATH_CONSTANT_W;

  // Sine divider. The dividend |sigma| 2^25 + floor(n/2) stays below 2^41,
  // and a quotient past the sine's range saturates to 2^18 - 1.
  localparam int unsigned SINE_SHIFT = TRIG_FRAC_W + INDEX_FRAC_W - BEAM_FRAC_W;
  localparam int unsigned SINE_DIVIDEND_W = SINE_MAG_W + SINE_SHIFT;
  localparam int unsigned SINE_QUOTIENT_W = WATER_SIN_W;

  // --------------------------------------------------------------------------
  // Path and depth
  // --------------------------------------------------------------------------

  // P = W x PATH_CONSTANT / n is formed as W x q + floor(W x r / n), with q
  // and r the quotient and remainder of PATH_CONSTANT / n, so the divider
  // after the bottom result needs only the bits of the water path.
  localparam int unsigned REM_W = INDEX_W;
  localparam int unsigned PATH_DIVIDEND_W = WATER_PATH_W + REM_W;
  localparam int unsigned PATH_QUOTIENT_W = WATER_PATH_W;
  localparam int unsigned PATH_PRODUCT_W = WATER_PATH_W + CONSTANT_QUOTIENT_W;
  localparam int unsigned PATH_W = PATH_PRODUCT_W + 1;

  // The depth uses the path held at 33 bits and the offset at 41 bits. Above
  // these the result saturates for any cosine (at least 724) and any sine
  // that is not 0.
  localparam int unsigned DEPTH_PATH_W = 33;
  localparam int unsigned HORIZ_PATH_W = 41;
  // Products are formed on slices of the water path and the path, so no
  // multiplier is wider than 8 x 16
  localparam int unsigned SLICE_W = 8;
  // Fraction bits of the path (Q.8) times a Q1.18 term
  localparam int unsigned ROUND_SHIFT = FRAC_W + TRIG_FRAC_W;

  // --------------------------------------------------------------------------
  // Tracker
  // --------------------------------------------------------------------------

  localparam int unsigned ERROR_W = POS_W + 1;
  localparam int unsigned STEP_ERROR_W = ERROR_W - FRAC_W;
  localparam int unsigned LIMIT_W = DELAY_W + 1;
  localparam int unsigned TRACK_SUM_W = DELAY_W + 2;

endpackage
