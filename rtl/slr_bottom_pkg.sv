// ============================================================================
// slr_bottom_pkg.sv : bottom detector timing, widths and candidates
// ============================================================================

package slr_bottom_pkg;

  import slr_pkg::*;

  // --------------------------------------------------------------------------
  // Start timing
  // --------------------------------------------------------------------------

  // verilog_format: off
  // Cycles from the filtered beat holding a lane's decision bin to the lane's
  // start pulse
  localparam int unsigned SURF_START_LATENCY  = 8;
  // Cycles from a start pulse to the registered start bin
  localparam int unsigned START_EVENT_LATENCY = 1;
  localparam int unsigned NIR_WAIT_BINS       = 16;
  localparam int unsigned START_SHIFT_MAX     = 16;
  localparam int unsigned TABLE_LATENCY       = 5;
  // verilog_format: on

  // A green start under LEAD and PHASE is taken from the surface's rising
  // edge, the quarter-level crossing of y(m) in bins m - 1 to m - 6, with
  // its reference 4 + 185/256 bins after the crossing

  // verilog_format: off
  localparam int unsigned RISE_SHIFT      = 2;
  localparam int unsigned RISE_SPAN       = 6;
  localparam int unsigned RISE_REACH      = 4;
  localparam int unsigned RISE_FRACTION   = 185;
  localparam int unsigned RISE_GAP_W      = $clog2(RISE_SPAN);
  // verilog_format: on

  // A start lies at most this many bins before its surface bin, k by rule 2
  // and 5 + k - 4 + 1 from the earliest edge bin, m - 5, when the crossing
  // lies more than 185/256 bin before it
  localparam int unsigned RISE_LEAD_BINS = RISE_SPAN - 1 + LEAD_MAX - RISE_REACH + 1;
  localparam int unsigned START_LEAD_BINS = (RISE_LEAD_BINS > LEAD_MAX) ? RISE_LEAD_BINS : LEAD_MAX;

  // The start bin lies at most this many bins before the bin whose pulse
  // decides it: a window of 32 bins, then the NIR wait and the lead, or the
  // offset shift, which holds the lead.
  localparam int unsigned START_REACH_BINS = SURF_WINDOW_MAX - 1 +
      ((NIR_WAIT_BINS + START_LEAD_BINS > START_SHIFT_MAX) ? NIR_WAIT_BINS + START_LEAD_BINS
                                                           : START_SHIFT_MAX);
  localparam int unsigned START_REACH_BEATS = (START_REACH_BINS + BEAT_SAMPLES - 1) / BEAT_SAMPLES;

  // A lane's phase is formed at its own pulse, so the NIR wait does not
  // delay it
  localparam int unsigned PHASE_REACH_BINS = SURF_WINDOW_MAX - 1 +
      ((START_LEAD_BINS > START_SHIFT_MAX) ? START_LEAD_BINS : START_SHIFT_MAX);
  localparam int unsigned PHASE_REACH_BEATS = (PHASE_REACH_BINS + BEAT_SAMPLES - 1) / BEAT_SAMPLES;

  // --------------------------------------------------------------------------
  // Threshold
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned THRESHOLD_SHIFT  = 12;
  localparam int unsigned NOISE_GAIN_W     = LANE_NOISE_W + GAIN_W - THRESHOLD_SHIFT;
  localparam int unsigned THRESHOLD_W      = NOISE_GAIN_W + FACTOR_W - THRESHOLD_SHIFT;
  localparam int unsigned THRESHOLD_STAGES = 4;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Start phase
  // --------------------------------------------------------------------------

  // The start unit repeats the surface fit of both lanes from the line, so
  // the phase is known inside the blanking. The fit reads from bin m - 1, at
  // most the window and one bin before the decision bin, to the green tail
  // bin, at most 31 bins after it. The green lane also reads its rising
  // edge, down to bin m - 6.

  // verilog_format: off
  localparam int unsigned FIT_REACH_BEATS  = (SURF_WINDOW_MAX + BEAT_SAMPLES - 1) / BEAT_SAMPLES;
  localparam int unsigned RISE_REACH_BEATS = (SURF_WINDOW_MAX - 1 + RISE_SPAN + BEAT_SAMPLES - 1)
                                             / BEAT_SAMPLES;
  localparam int unsigned TAIL_REACH_BEATS = (BEAT_SAMPLES - 1 + (1 << TAIL_DISTANCE_W) - 1)
                                             / BEAT_SAMPLES;
  localparam int unsigned FIT_AGES         = SURF_START_LATENCY + FIT_REACH_BEATS;
  localparam int unsigned RISE_AGES        = SURF_START_LATENCY + RISE_REACH_BEATS;
  localparam int unsigned FIT_STAGES       = 3;
  localparam int unsigned FIT_DIV_LATENCY  = FRAC_W + 1;
  localparam int unsigned PHASE_STAGES     = 2;
  localparam int unsigned PHASE_LATENCY    = FIT_STAGES + FIT_DIV_LATENCY + PHASE_STAGES;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Delay line
  // --------------------------------------------------------------------------

  // A beat has age a in the a-th cycle after the one it was on the input in,
  // and the line holds ages 1 to LINE_BEATS. The decay stream meets a beat at
  // DECAY_AGE, is held one beat so that both neighbours of every bin are
  // present, and is moved by the phase in DECAY_STAGES more. The phase is
  // read in the first of them, PHASE_AGE at the latest, so that the start
  // amplitude's step and |p| are registered before their product.

  // A start from the rising edge also waits for the edge search, which ends
  // FIT_STAGES cycles after the green pulse. Near the gate end that is after
  // the NIR wait.
  localparam int unsigned RISE_START_BEATS = FIT_STAGES
      + (SURF_WINDOW_MAX - 1 + RISE_LEAD_BINS + BEAT_SAMPLES - 1) / BEAT_SAMPLES;

  // verilog_format: off
  localparam int unsigned EVENT_AGE     = SURF_START_LATENCY;
  localparam int unsigned START_AGE     = SURF_START_LATENCY + START_EVENT_LATENCY
                                          + ((START_REACH_BEATS > RISE_START_BEATS)
                                             ? START_REACH_BEATS : RISE_START_BEATS);
  localparam int unsigned PHASE_AGE     = SURF_START_LATENCY + PHASE_REACH_BEATS + PHASE_LATENCY;
  localparam int unsigned DECAY_STAGES  = 3;
  localparam int unsigned PHASE_READ_STAGE = 1;
  localparam int unsigned STREAM_AGE    = (START_AGE + TABLE_LATENCY + PHASE_READ_STAGE
                                           >= PHASE_AGE) ? START_AGE
                                          : PHASE_AGE - PHASE_READ_STAGE - TABLE_LATENCY;
  localparam int unsigned REF_AGE       = STREAM_AGE + 1;
  localparam int unsigned DECAY_AGE     = STREAM_AGE + TABLE_LATENCY;
  localparam int unsigned LINE_BEATS    = DECAY_AGE + 1 + DECAY_STAGES;
  localparam int unsigned PRODUCT_STAGES = 3;
  localparam int unsigned RESIDUAL_AGE  = LINE_BEATS + PRODUCT_STAGES;
  localparam int unsigned THRESHOLD_AGE = RESIDUAL_AGE - THRESHOLD_STAGES;
  localparam int unsigned GATE_CYCLE_W  = $clog2(GATE_BEATS + LINE_BEATS + 1);
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Result latency
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned RESIDUAL_STAGES = PRODUCT_STAGES + 1;
  localparam int unsigned TRACK_STAGES    = 1;
  // The candidate still open at the gate end closes one cycle after the last
  // beat, into the close register
  localparam int unsigned CLOSE_STAGES    = 2;
  localparam int unsigned TERM_STAGES     = 2;
  localparam int unsigned LIST_STAGES     = 1;
  localparam int unsigned SELECT_STAGES   = 2;
  localparam int unsigned RESULT_STAGES   = 2;
  localparam int unsigned BOTTOM_LATENCY  = LINE_BEATS + RESIDUAL_STAGES + TRACK_STAGES
                                            + CLOSE_STAGES + TERM_STAGES + LIST_STAGES
                                            + SELECT_STAGES + FIT_DIV_LATENCY + RESULT_STAGES;
  localparam int unsigned BOTTOM_LATENCY_MAX = 60;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned SLOT_W          = $clog2(BEAT_SAMPLES);
  localparam int unsigned LANE_IDX_W      = $clog2(NUM_LANES);
  localparam int unsigned AMP_W           = FILT_W - 1;
  localparam int unsigned DECAY_SHIFT     = 15;
  localparam int unsigned PROD_SLICE_W    = 4;
  // Ratios reach 2, so floor(A x E / 32768) needs one bit more than A, and y
  // minus it falls to about -3 x 2^(FILT_W-1)
  localparam int unsigned SCALED_W        = AMP_W + TABLE_W - DECAY_SHIFT;
  localparam int unsigned RESID_W         = SCALED_W + 2;
  localparam int unsigned REGION_W        = $clog2(GATE_SAMPLES + 2 ** BLANK_W);
  localparam int unsigned SHIFT_BINS_W    = $clog2(START_SHIFT_MAX) + 2;
  localparam int unsigned ORIGIN_SHIFT_W  = SHIFT_BINS_W + 1;
  localparam int unsigned MERGED_W        = BLANK_W;
  localparam int unsigned SHALLOW_W       = 8;
  localparam int unsigned COUNT_BEAT_W    = SLOT_W + 1;
  localparam int unsigned LIST_ENTRIES    = 8;
  localparam int unsigned NUM_W           = RESID_W + 1;
  localparam int unsigned NUM_MAG_W       = RESID_W;
  localparam int unsigned DEN_HALF_W      = RESID_W + 2;
  localparam int unsigned CONF_SCALE      = 2;
  localparam int unsigned CONF_DIVIDEND_W = FILT_W + CONF_SCALE;
  localparam int unsigned CONF_PRODUCT_W  = THRESHOLD_W + CONF_W;
  localparam int unsigned CONF_SPLIT_W    = THRESHOLD_W / 2;
  localparam int unsigned CONF_PART_W     = THRESHOLD_W - CONF_SPLIT_W + CONF_W;
  localparam int unsigned FIT_DIVIDEND_W  = NUM_MAG_W + FRAC_W;
  localparam int unsigned FIT_DIVISOR_W   = DEN_HALF_W;
  localparam int unsigned FRAC_LIMIT      = 128;
  localparam int unsigned GREEN_FRAC_LIMIT = 255;
  localparam int unsigned PHASE_LIMIT     = 255;
  localparam int unsigned SURF_NUM_W      = FILT_W + 2;
  localparam int unsigned SURF_DIVIDEND_W = FILT_W + 1 + FRAC_W;
  localparam int unsigned SURF_DIVISOR_W  = FILT_W + 2;
  localparam int unsigned TAIL_SPLIT_W    = FILT_W / 2;
  localparam int unsigned TAIL_HIGH_W     = FILT_W - TAIL_SPLIT_W + TAIL_WEIGHT_W + 1;
  localparam int unsigned TAIL_LOW_W      = TAIL_SPLIT_W + TAIL_WEIGHT_W;
  localparam int unsigned PHASE_SUM_W     = POS_W + 2;
  localparam int unsigned DECAY_DIFF_W    = TABLE_W + 1;
  localparam int unsigned DECAY_MOVE_W    = DECAY_DIFF_W + FRAC_W + 1;
  localparam int unsigned AMP_DIFF_W      = FILT_W + 1;
  localparam int unsigned AMP_MOVE_W      = AMP_DIFF_W + FRAC_W + 1;
  localparam int unsigned PHASE_HALF_W    = FRAC_W / 2;
  localparam int unsigned AMP_PART_W      = AMP_DIFF_W + PHASE_HALF_W + 1;
  localparam int unsigned AMP_SUM_W       = AMP_MOVE_W + 1;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Gate edge
  // --------------------------------------------------------------------------

  // A filtered bin reads the input from 11 bins before to 12 after it, and
  // the fit reads one bin either side of the peak. A peak outside
  // EDGE_LOW_BIN to EDGE_HIGH_BIN has a fit whose filter support leaves the
  // gate.

  // verilog_format: off
  localparam int unsigned FILT_LEAD_BINS  = TAPS / 2 - 1;
  localparam int unsigned FILT_TRAIL_BINS = TAPS / 2;
  localparam int unsigned FIT_REACH_BINS  = 1;
  localparam int unsigned EDGE_LOW_BIN    = FILT_LEAD_BINS + FIT_REACH_BINS;
  localparam int unsigned EDGE_HIGH_BIN   = GATE_SAMPLES - 1 - FILT_TRAIL_BINS - FIT_REACH_BINS;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Beats and candidates
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                                        first;
    logic                                        last;
    logic [BEAT_SAMPLES-1:0][FILT_W-1:0] sample;
    logic [BEAT_SAMPLES-1:0][GAIN_W-1:0]         gain;
  } line_beat_t;

  // Residual beat after the threshold compare
  typedef struct packed {
    logic                                      first;
    logic                                      last;
    logic [GATE_BEAT_W-1:0]                    beat;
    logic [BEAT_SAMPLES-1:0]                   blank;
    logic [BEAT_SAMPLES-1:0]                   region;
    logic [BEAT_SAMPLES-1:0]                   above;
    logic [BEAT_SAMPLES-1:0][BEAT_SAMPLES-1:0] greater;
    logic [BEAT_SAMPLES-1:0][RESID_W-1:0]      resid;
    logic [BEAT_SAMPLES-1:0][THRESHOLD_W-1:0]  threshold;
  } resid_beat_t;

  // Peak of the candidate bins of one beat, or of a whole candidate
  typedef struct packed {
    logic signed [RESID_W-1:0] resid;
    logic [GATE_BIN_W-1:0]     bin;
    logic [THRESHOLD_W-1:0]    threshold;
    logic signed [RESID_W-1:0] left;
    logic signed [RESID_W-1:0] right;
    logic                      right_pending;
  } peak_t;

  // One beat of the candidate track
  typedef struct packed {
    logic                      last;
    logic                      close_open;
    logic                      segment;
    logic                      segment_new;
    logic [COUNT_BEAT_W-1:0]   segment_count;
    peak_t                     peak;
    logic signed [RESID_W-1:0] resid_first;
  } track_beat_t;

  typedef struct packed {
    logic [FILT_W-1:0]         amp;
    logic [GATE_BIN_W-1:0]     bin;
    logic [WIDTH_W-1:0]        width;
    logic [THRESHOLD_W-1:0]    threshold;
    logic signed [RESID_W-1:0] left;
    logic signed [RESID_W-1:0] right;
    logic [CONF_PART_W-1:0]    conf_low;
    logic [CONF_PART_W-1:0]    conf_high;
  } candidate_t;

  typedef struct packed {
    logic [FILT_W-1:0]      amp;
    logic [GATE_BIN_W-1:0]  bin;
    logic [WIDTH_W-1:0]     width;
    logic [THRESHOLD_W-1:0] threshold;
    logic                   pass;
    logic                   fit;
    logic                   num_negative;
    logic [NUM_MAG_W-1:0]   num_mag;
    logic [DEN_HALF_W-2:0]  den_half;
  } entry_t;

  // Samples as the start fit reads them, green at ages 0 to RISE_AGES and
  // NIR at ages 0 to FIT_AGES
  typedef struct packed {
    logic [RISE_AGES:0][BEAT_SAMPLES-1:0][FILT_W-1:0] green;
    logic [FIT_AGES:0][BEAT_SAMPLES-1:0][FILT_W-1:0]  nir;
  } fit_sample_t;

  // Sums of the start phase and their range tests, ahead of the clamp
  typedef struct packed {
    logic signed [PHASE_SUM_W-1:0] phase;
    logic signed [PHASE_SUM_W-1:0] phase_low;
    logic signed [PHASE_SUM_W-1:0] phase_high;
    logic                          pos_low;
    logic                          pos_high;
  } phase_sums_t;

  // Phase of the start, |p| and the sign of p
  typedef struct packed {
    logic              negative;
    logic [FRAC_W-1:0] magnitude;
  } phase_t;

endpackage
