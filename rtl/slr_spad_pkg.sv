// ============================================================================
// slr_spad_pkg.sv : SPAD histogrammer widths, settings, items and beats
// ============================================================================

package slr_spad_pkg;

  // --------------------------------------------------------------------------
  // Build
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned BEAMS         = slr_spad_build_pkg::NUM_BEAMS;
  localparam int unsigned BINS_MAX      = slr_spad_build_pkg::MAX_BINS;
  localparam int unsigned BINS_MIN      = slr_spad_build_pkg::MIN_BINS;
  localparam int unsigned SHOTS_MAX     = slr_spad_build_pkg::MAX_SHOTS;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned BEAM_W        = (BEAMS > 1) ? $clog2(BEAMS) : 1;
  localparam int unsigned BEAM_COUNT_W  = $clog2(BEAMS + 1);
  localparam int unsigned CODE_W        = 16;
  localparam int unsigned COUNT_W       = 16;
  localparam int unsigned WORD_BINS     = 4;
  localparam int unsigned LANE_W        = 2;
  localparam int unsigned WORD_W        = COUNT_W * WORD_BINS;
  localparam int unsigned BANK_WORDS    = BINS_MAX / WORD_BINS;
  localparam int unsigned WORD_ADDR_W   = $clog2(BANK_WORDS);
  localparam int unsigned BIN_W         = $clog2(BINS_MAX);
  localparam int unsigned NUM_BINS_W    = BIN_W + 1;
  localparam int unsigned SHOTS_W       = $clog2(SHOTS_MAX) + 1;
  localparam int unsigned SHIFT_W       = 3;
  localparam int unsigned DEAD_W        = 8;
  localparam int unsigned SEQ_W         = 32;
  localparam int unsigned TOD_W         = 64;
  localparam int unsigned DROP_W        = 16;
  localparam int unsigned PREGATE_W     = 16;
  localparam int unsigned CORR_W        = 32;
  localparam int unsigned CORR_FRAC     = 16;
  localparam int unsigned CLASS_W       = NUM_BINS_W;
  localparam int unsigned CLASS_INC_W   = $clog2(WORD_BINS + 1);
  localparam int unsigned HIST_DATA_W   = 256;
  localparam int unsigned BEAT_BINS     = HIST_DATA_W / CORR_W;
  localparam int unsigned AXIL_ADDR_W   = 12;
  localparam int unsigned AXIL_DATA_W   = 32;
  localparam int unsigned COUNTER_W     = 32;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Timing
  // --------------------------------------------------------------------------

  // verilog_format: off
  // Cycles from the shot end at the ports until every event of the shot has
  // been written into its bank
  localparam int unsigned DRAIN_CYCLES      = 8;
  // Cycles from a read command to the word on hist_read_data
  localparam int unsigned HIST_READ_LATENCY = 2;
  // Beats of the output queue, and the readout's credits
  localparam int unsigned OUT_QUEUE_DEPTH   = 16;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Identification
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam logic [31:0] SPAD_ID           = 32'h534C_5348;
  localparam logic [7:0]  RELEASE_MAJOR     = 8'd0;
  localparam logic [7:0]  RELEASE_MINOR     = 8'd1;
  localparam logic [3:0]  BEAT_FORMAT       = 4'd1;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MODE_RAW   = 2'd0,
    MODE_DEAD  = 2'd1,
    MODE_FIRST = 2'd2
  } spad_mode_e;

  typedef struct packed {
    logic [BEAMS-1:0][CODE_W-1:0] gate_start;
    logic [BEAMS-1:0]             beam_mask;
    spad_mode_e                   mode;
    logic [DEAD_W-1:0]            dead_bins;
    logic [SHIFT_W-1:0]           bin_shift;
    logic [NUM_BINS_W-1:0]        num_bins;
    logic [SHOTS_W-1:0]           shots;
  } spad_cfg_t;

  // Guard bins held before output bin 0: DEAD_BINS rounded up to a whole
  // word in dead-time mode, none otherwise. The commit rules keep the guard
  // within the bank, so it fits NUM_BINS_W in every build.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NUM_BINS_W-1:0] guard_bins(input spad_cfg_t cfg);
    logic [DEAD_W:0] rounded;
    rounded = {1'b0, cfg.dead_bins} + (DEAD_W + 1)'(WORD_BINS - 1);
    rounded[LANE_W-1:0] = '0;
    return (cfg.mode == MODE_DEAD) ? NUM_BINS_W'(rounded) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Frame to histogram units
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                   valid;
    logic                   bank;
    logic [WORD_ADDR_W-1:0] word;
    logic [LANE_W-1:0]      lane;
  } spad_bin_event_t;

  // Closed histogram, handed from the frame unit to the readout
  typedef struct packed {
    logic                            bank;
    logic [SEQ_W-1:0]                seq_first;
    logic [TOD_W-1:0]                tod_first;
    logic [SHOTS_W-1:0]              shots;
    logic [DROP_W-1:0]               dropped;
    logic                            short_hist;
    logic [BEAMS-1:0][PREGATE_W-1:0] pregate;
    spad_cfg_t                       cfg;
  } spad_hist_desc_t;

  typedef struct packed {
    logic        shot_open;
    logic        hist_open;
    logic        hist_waiting;
    logic        readout_busy;
    logic [SEQ_W-1:0] seq_next;
  } spad_frame_status_t;

  typedef struct packed {
    logic                    shot;
    logic                    dropped_shot;
    logic [1:0]              framing_errors;
    logic [BEAM_COUNT_W-1:0] events_in_gate;
    logic [BEAM_COUNT_W-1:0] events_out_gate;
    logic [BEAM_COUNT_W-1:0] events_no_shot;
    logic [BEAM_COUNT_W-1:0] events_dropped;
  } spad_frame_counts_t;

  // --------------------------------------------------------------------------
  // Readout to histogram units
  // --------------------------------------------------------------------------

  // Read or clear of one word of one bank of one beam
  typedef struct packed {
    logic                   valid;
    logic [BEAM_W-1:0]      beam;
    logic                   bank;
    logic [WORD_ADDR_W-1:0] word;
  } spad_word_cmd_t;

  // --------------------------------------------------------------------------
  // Item stream, readout to correction to packer
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ITEM_HEADER  = 2'd0,
    ITEM_WORD    = 2'd1,
    ITEM_TRAILER = 2'd2
  } spad_item_e;

  typedef struct packed {
    logic                            valid;
    spad_item_e                      kind;
    logic                            guard;
    logic                            last;
    logic [BEAM_W-1:0]               beam;
    logic [WORD_BINS-1:0][COUNT_W-1:0] counts;
  } spad_raw_item_t;

  typedef struct packed {
    logic [CLASS_W-1:0] no_info;
    logic [CLASS_W-1:0] saturated;
    logic [CLASS_W-1:0] negative;
    logic [CLASS_W-1:0] full;
  } spad_bin_classes_t;

  typedef struct packed {
    logic                             valid;
    spad_item_e                       kind;
    logic                             last;
    logic [BEAM_W-1:0]                beam;
    logic [WORD_BINS-1:0][CORR_W-1:0] values;
    spad_bin_classes_t                classes;
  } spad_corr_item_t;

  typedef struct packed {
    logic [CLASS_INC_W-1:0] saturated;
    logic [CLASS_INC_W-1:0] full;
  } spad_pileup_counts_t;

  // --------------------------------------------------------------------------
  // Correction
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam logic [CORR_W-1:0] CORR_SATURATED = '1;
  // Fraction bits of the logarithm table and of ln 2
  localparam int unsigned LOG_FRAC           = 24;
  localparam int unsigned LOG_INDEX_W        = 8;
  localparam int unsigned LOG_INTERP_W       = 3;
  localparam logic [23:0] LN2_Q24            = 24'd11629080;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Output beats
  // --------------------------------------------------------------------------

  typedef enum logic [3:0] {
    KIND_HEADER  = 4'd1,
    KIND_TRAILER = 4'd2
  } spad_beat_kind_e;

  typedef struct packed {
    logic [63:0]           reserved_255_192;
    logic [TOD_W-1:0]      tod_first;
    logic [SEQ_W-1:0]      seq_first;
    logic [CODE_W-1:0]     gate_start;
    logic [DROP_W-1:0]     dropped;
    logic [4:0]            reserved_63_59;
    logic [10:0]           shots;
    logic [4:0]            reserved_47_43;
    logic [10:0]           num_bins;
    logic [7:0]            dead_bins;
    logic [4:0]            reserved_23_19;
    logic [2:0]            bin_shift;
    logic [1:0]            reserved_15_14;
    logic [1:0]            mode;
    logic [3:0]            beam;
    logic [3:0]            format;
    spad_beat_kind_e       kind;
  } spad_header_beat_t;

  // Trailer flag bits
  typedef enum int unsigned {
    FLAG_SHORT        = 0,
    FLAG_DROPS        = 1,
    FLAG_NO_INFO      = 2,
    FLAG_SATURATED    = 3,
    FLAG_NEGATIVE     = 4,
    FLAG_FULL         = 5,
    FLAG_PREGATE_FULL = 6
  } spad_flag_e;

  typedef struct packed {
    logic [95:0]       reserved_255_160;
    logic [SEQ_W-1:0]  seq_first;
    logic [15:0]       reserved_127_112;
    logic [15:0]       pregate;
    logic [15:0]       full;
    logic [15:0]       negative;
    logic [15:0]       saturated;
    logic [15:0]       no_info;
    logic [7:0]        reserved_31_24;
    logic [7:0]        flags;
    logic [3:0]        reserved_15_12;
    logic [3:0]        beam;
    logic [3:0]        format;
    spad_beat_kind_e   kind;
  } spad_trailer_beat_t;

endpackage
