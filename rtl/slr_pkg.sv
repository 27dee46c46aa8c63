// ============================================================================
// slr_pkg.sv : widths, beats, descriptors, settings and record
// ============================================================================

package slr_pkg;

  // --------------------------------------------------------------------------
  // Build
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned CHANNELS         = slr_build_pkg::NUM_CHANNELS;
  localparam int unsigned NIR_CHANNEL      = slr_build_pkg::NIR_CHANNEL;
  localparam int unsigned GATE_SAMPLES     = slr_build_pkg::GATE_SAMPLES;
  localparam int unsigned MAX_SHOTS        = slr_build_pkg::MAX_SHOTS;
  localparam int unsigned SHOT_QUEUE_DEPTH = slr_build_pkg::SHOT_QUEUE_DEPTH;
  // verilog_format: on

  // verilog_format: off
  localparam int unsigned BEAT_SAMPLES     = 4;
  localparam int unsigned GATE_BEATS       = GATE_SAMPLES / BEAT_SAMPLES;
  localparam int unsigned GATE_BIN_W       = $clog2(GATE_SAMPLES);
  localparam int unsigned GATE_BEAT_W      = $clog2(GATE_BEATS);
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Shot timing
  // --------------------------------------------------------------------------

  // verilog_format: off
  // Cycles from the bus cycle of the last gate sample to the record
  localparam int unsigned SLOT_CYCLES      = 128;
  // Minimum cycles from one gate's last bus cycle to the next gate's first
  localparam int unsigned GATE_SPACING     = 128;
  localparam int unsigned BASELINE_SAMPLES = 64;
  // Minimum cycles from the binding event to the first baseline bus cycle
  localparam int unsigned PLACE_LEAD       = 8;
  // Cycles from a gate's last bus cycle to its tracker result
  localparam int unsigned TRACK_LATENCY    = 100;
  // Edges from the one sampling the last gate sample to the one sampling
  // the capture end-of-gate pulse in the register unit
  localparam int unsigned GATE_END_LATENCY = 2;
  localparam int unsigned OUT_QUEUE_DEPTH  = 16;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned SAMPLE_W         = 12;
  localparam int unsigned GATE_W           = 13;
  localparam int unsigned SUM_W            = 20;
  localparam int unsigned NOISE_W          = 16;
  localparam int unsigned NOISE_SUM_W      = 22;
  localparam int unsigned LANE_W           = 18;
  localparam int unsigned LANE_NOISE_W     = 20;
  localparam int unsigned GAIN_W           = 16;
  localparam int unsigned WEIGHT_W         = 8;
  localparam int unsigned SHIFT_W          = 5;
  localparam int unsigned COEF_W           = 12;
  localparam int unsigned TAPS             = 24;
  localparam int unsigned FILT_W           = 24;
  localparam int unsigned FACTOR_W         = 16;
  localparam int unsigned OFFSET_W         = 16;
  localparam int unsigned SURF_WINDOW_MAX  = 32;
  localparam int unsigned WINDOW_W         = 6;
  localparam int unsigned TAIL_WEIGHT_W    = 8;
  localparam int unsigned TAIL_DISTANCE_W  = 5;
  localparam int unsigned LEAD_W           = 2;
  localparam int unsigned LEAD_MAX         = 3;
  localparam int unsigned BIN_W            = 12;
  localparam int unsigned FRAC_W           = 8;
  localparam int unsigned POS_W            = BIN_W + FRAC_W;
  localparam int unsigned WIDTH_W          = 6;
  localparam int unsigned SEQ_W            = 32;
  localparam int unsigned TAG_W            = 16;
  localparam int unsigned TOD_W            = 64;
  localparam int unsigned K_W              = 6;
  localparam int unsigned COUNT_W          = 7;
  localparam int unsigned GEN_W            = 4;
  localparam int unsigned LOST_W           = 4;
  localparam int unsigned DELAY_W          = 16;
  localparam int unsigned T0_WIN_W         = 10;
  localparam int unsigned TABLE_ENTRIES    = 1024;
  localparam int unsigned TABLE_W          = 16;
  localparam int unsigned TABLE_ADDR_W     = 9;
  localparam int unsigned BLANK_W          = 10;
  localparam int unsigned CONF_W           = 5;
  localparam int unsigned SINE_W           = 16;
  localparam int unsigned INDEX_W          = 24;
  localparam int unsigned HOLD_W           = 8;
  localparam int unsigned WATER_PATH_W     = 18;
  localparam int unsigned MM_W             = 16;
  localparam int unsigned NAV_FIFO_DEPTH   = 16;
  localparam int unsigned RECORD_W         = 256;
  localparam int unsigned NAV_W            = 64;
  localparam int unsigned COUNTER_W        = 32;
  // verilog_format: on

  // verilog_format: off
  localparam int unsigned NUM_LANES        = 2;
  localparam int unsigned LANE_GREEN       = 0;
  localparam int unsigned LANE_NIR         = 1;
  // verilog_format: on

  // verilog_format: off
  localparam logic [SAMPLE_W-1:0] FULL_SCALE = '1;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // AXI4-Lite
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned AXIL_ADDR_W      = 13;
  localparam int unsigned AXIL_DATA_W      = 32;
  // verilog_format: on

  // verilog_format: off
  localparam logic [1:0] AXI_RESP_OKAY     = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR   = 2'b10;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  // Placement settings, copied into each shot-queue entry at its trigger
  typedef struct packed {
    logic [GEN_W-1:0]    gen;
    logic [CHANNELS-1:0] ch_enable;
    logic [COUNT_W-1:0]  shots;
    logic [T0_WIN_W-1:0] t0_win_start;
    logic [T0_WIN_W-1:0] t0_win_len;
    logic [SAMPLE_W-1:0] t0_threshold;
    logic [DELAY_W-1:0]  t0_nominal;
    logic [DELAY_W-1:0]  gate_delay;
    logic [DELAY_W-1:0]  delay_min;
    logic [DELAY_W-1:0]  delay_max;
    logic                track_enable;
  } place_set_t;

  // Use of the decay table, DECAY_MODE
  typedef struct packed {
    logic [LEAD_W-1:0] lead;
    logic              phase;
    logic              ref_level;
  } decay_mode_t;

  // Processing settings, read from the active copy
  typedef struct packed {
    logic [CHANNELS-1:0]                        ch_enable;
    logic [CHANNELS-1:0][WEIGHT_W-1:0]          weight;
    logic [SHIFT_W-1:0]                         combine_shift;
    logic [GAIN_W-1:0]                          nir_gain;
    logic [1:0]                                 gain_step;
    logic [NUM_LANES-1:0][SHIFT_W-1:0]          filt_shift;
    logic [NUM_LANES-1:0][TAPS-1:0][COEF_W-1:0] coef;
    logic [NUM_LANES-1:0][FACTOR_W-1:0]         surf_factor;
    logic [WINDOW_W-1:0]                        surf_window;
    logic [NUM_LANES-1:0][OFFSET_W-1:0]         lane_offset;
    logic [TAIL_WEIGHT_W-1:0]                   tail_weight;
    logic [TAIL_DISTANCE_W-1:0]                 tail_distance;
    logic [BLANK_W-1:0]                         bot_blank;
    logic [FACTOR_W-1:0]                        bot_factor;
    logic [WIDTH_W-1:0]                         bot_width_min;
    logic [WIDTH_W-1:0]                         bot_width_max;
    logic [CONF_W-1:0]                          bot_conf_min;
    logic [7:0]                                 shallow_limit;
    logic [1:0]                                 decay_step;
    decay_mode_t                                decay_mode;
    logic [INDEX_W-1:0]                         group_index;
    logic [POS_W-1:0]                           track_target;
    logic [DELAY_W-1:0]                         track_step;
    logic [HOLD_W-1:0]                          track_hold;
  } proc_set_t;

  // --------------------------------------------------------------------------
  // Shot descriptors
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [TOD_W-1:0]   tod;
    logic [K_W-1:0]     k;
    logic [COUNT_W-1:0] shots;
    logic [GEN_W-1:0]   gen;
    logic [FRAC_W-1:0]  t0_frac;
    logic [DELAY_W-1:0] delay;
    logic [DELAY_W-1:0] bound_delay;
    logic               t0_missing;
    logic               deferred;
    logic               trig_skew;
    logic               sample_invalid;
  } shot_info_t;

  typedef struct packed {
    shot_info_t                       info;
    logic [CHANNELS-1:0][NOISE_W-1:0] noise;
  } shot_desc_t;

  typedef struct packed {
    logic [COUNT_W-1:0]                   count;
    logic [CHANNELS-1:0][NOISE_SUM_W-1:0] noise_sum;
  } acc_desc_t;

  typedef struct packed {logic [NUM_LANES-1:0][LANE_NOISE_W-1:0] noise;} lane_desc_t;

  // --------------------------------------------------------------------------
  // Gate beats
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                                                      first;
    logic                                                      last;
    logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][GATE_W-1:0] sample;
    logic [CHANNELS-1:0][BEAT_SAMPLES-1:0]                     clip;
  } cap_beat_t;

  typedef struct packed {
    logic                                             first;
    logic                                             last;
    logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][SUM_W-1:0] sum;
    logic [CHANNELS-1:0][BEAT_SAMPLES-1:0]            clip;
  } acc_beat_t;

  typedef struct packed {
    logic                                                       first;
    logic                                                       last;
    logic [NUM_LANES-1:0][BEAT_SAMPLES-1:0][LANE_W-1:0] sample;
    logic [NUM_LANES-1:0][BEAT_SAMPLES-1:0]                     clip;
    logic [BEAT_SAMPLES-1:0][GAIN_W-1:0]                        green_gain;
  } lane_beat_t;

  typedef struct packed {
    logic                                                       first;
    logic                                                       last;
    logic [NUM_LANES-1:0][BEAT_SAMPLES-1:0][FILT_W-1:0] sample;
    logic [NUM_LANES-1:0][BEAT_SAMPLES-1:0]                     clip;
    logic [BEAT_SAMPLES-1:0][GAIN_W-1:0]                        green_gain;
  } filt_beat_t;

  // --------------------------------------------------------------------------
  // Unit results and events
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                   found;
    logic [BIN_W-1:0]       bin;
    logic signed [FRAC_W:0] frac;
    logic [POS_W-1:0]       pos;
    logic [FILT_W-1:0]      amp;
    logic [WIDTH_W-1:0]     width;
    logic                   clipped;
    logic                   edge_hit;
  } surf_lane_t;

  typedef struct packed {
    surf_lane_t [NUM_LANES-1:0] lane;
    logic                       use_nir;
  } surf_result_t;

  // What the record of a gate takes from the accumulator. A record with
  // sum_record clear is a single-shot record: one shot, its own fraction and
  // its placed delay.
  typedef struct packed {
    logic               final_shot;
    logic               sum_record;
    logic               saturated;
    logic [COUNT_W-1:0] count;
    logic [FRAC_W-1:0]  t0_frac;
    logic [DELAY_W-1:0] delay;
  } acc_result_t;

  // A valid pulse with hold clear drops the tracker value
  typedef struct packed {
    logic               valid;
    logic               hold;
    logic [DELAY_W-1:0] delay;
  } track_t;

  // Surface decision of one lane for the bottom search, a one-cycle pulse
  typedef struct packed {
    logic             valid;
    logic [BIN_W-1:0] bin;
    logic [BIN_W-1:0] decision_bin;
  } surf_start_t;

  typedef struct packed {
    logic                    found;
    logic                    edge_hit;
    logic                    shallow;
    logic                    start_edge;
    logic [POS_W-1:0]        pos;
    logic [FILT_W-1:0]       amp;
    logic [WIDTH_W-1:0]      width;
    logic [CONF_W-1:0]       conf;
    logic [WATER_PATH_W-1:0] water_path;
  } bottom_result_t;

  typedef struct packed {
    logic                   nav_stale;
    logic [MM_W-1:0]        depth_mm;
    logic signed [MM_W-1:0] horiz_mm;
  } range_result_t;

  typedef struct packed {
    logic trig_accepted;
    logic trig_overrun;
    logic t0_missing;
    logic deferred;
    logic trig_skew;
    logic sample_invalid;
  } cap_events_t;

  typedef struct packed {
    logic                    req;
    logic                    we;
    logic [TABLE_ADDR_W-1:0] addr;
    logic [AXIL_DATA_W-1:0]  wdata;
  } table_req_t;

  typedef struct packed {
    logic                   ack;
    logic [AXIL_DATA_W-1:0] rdata;
  } table_rsp_t;

  // --------------------------------------------------------------------------
  // Record
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned FLAG_NO_SURFACE     = 0;
  localparam int unsigned FLAG_SURF_NIR       = 1;
  localparam int unsigned FLAG_SURF_CLIPPED   = 2;
  localparam int unsigned FLAG_SURF_EDGE      = 3;
  localparam int unsigned FLAG_NO_BOTTOM      = 4;
  localparam int unsigned FLAG_BOT_EDGE       = 5;
  localparam int unsigned FLAG_SHALLOW        = 6;
  localparam int unsigned FLAG_T0_MISSING     = 7;
  localparam int unsigned FLAG_DEFERRED       = 8;
  localparam int unsigned FLAG_TRIG_SKEW      = 9;
  localparam int unsigned FLAG_SAMPLE_INVALID = 10;
  localparam int unsigned FLAG_NAV_STALE      = 11;
  localparam int unsigned FLAG_SATURATED      = 12;
  localparam int unsigned FLAG_LOST           = 13;
  localparam int unsigned FLAG_FINAL          = 14;
  localparam int unsigned FLAG_START_EDGE     = 15;
  localparam int unsigned FLAGS_W             = 16;
  // verilog_format: on

  // Field order is most significant first; bit positions are in the
  // record layout table of the interface specification.
  typedef struct packed {
    logic signed [15:0] horiz_mm;
    logic [15:0]        depth_mm;
    logic [CONF_W-1:0]  conf;
    logic [WIDTH_W-1:0] bot_width;
    logic [15:0]        bot_amp;
    logic [17:0]        water_path;
    logic [WIDTH_W-1:0] surf_width;
    logic [15:0]        surf_amp;
    logic [23:0]        surf_range;
    logic [COUNT_W-1:0] count;
    logic [K_W-1:0]     k;
    logic [LOST_W-1:0]  lost;
    logic [GEN_W-1:0]   gen;
    logic [FLAGS_W-1:0] flags;
    logic [TOD_W-1:0]   tod;
    logic [SEQ_W-1:0]   seq;
  } record_t;

endpackage
