// ============================================================================
// slr_regs_map.sv : register map, setting copies and commit
// ============================================================================

module slr_regs_map
  import slr_pkg::*;
#(
    parameter  int REG_WORD_W = 10,
    parameter  int COUNTERS   = 10,
    localparam int STRB_W     = AXIL_DATA_W / 8
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                   axil_map_write,
    input  logic [ REG_WORD_W-1:0] axil_map_write_word,
    input  logic [AXIL_DATA_W-1:0] axil_map_write_data,
    input  logic [     STRB_W-1:0] axil_map_write_strb,
    output logic                   map_axil_write_ok,
    input  logic [ REG_WORD_W-1:0] axil_map_read_word,
    output logic [AXIL_DATA_W-1:0] map_axil_read_data,
    output logic                   map_axil_read_ok,

    // Counters
    input  logic [COUNTERS-1:0][COUNTER_W-1:0] counters_map_value,
    input  logic [   SEQ_W-1:0]                counters_map_seq_next,
    output logic                               map_counters_clear,

    // Tables
    input  logic axil_map_gain_written,
    input  logic axil_map_decay_written,
    output logic map_axil_commit_busy,
    output logic map_axil_gain_swap,
    output logic map_axil_decay_swap,
    output logic regs_gain_table_bank,
    output logic regs_bottom_table_bank,

    // Capture and packer
    output logic       regs_capture_enable,
    output logic       regs_capture_commit_pending,
    output place_set_t regs_capture_place_sw,
    output place_set_t regs_capture_place_staged,
    input  logic       capture_regs_commit_step1,
    input  logic       capture_regs_commit_step2,
    input  logic       capture_regs_idle,
    input  logic       packer_map_busy,

    // Processing settings and nav flush
    output proc_set_t regs_proc,
    output logic      regs_range_flush
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h534C_5250;
  localparam logic [AXIL_DATA_W-1:0] BUILD_VALUE = {
    8'(SHOT_QUEUE_DEPTH), 8'(MAX_SHOTS), 8'(GATE_BIN_W), 8'(CHANNELS)
  };

  localparam int unsigned WORD_ID = 'h000 >> 2;
  localparam int unsigned WORD_BUILD = 'h004 >> 2;
  localparam int unsigned WORD_CTRL = 'h008 >> 2;
  localparam int unsigned WORD_STATUS = 'h00C >> 2;
  localparam int unsigned WORD_SEQ_NEXT = 'h010 >> 2;
  localparam int unsigned WORD_CH_ENABLE = 'h100 >> 2;
  localparam int unsigned WORD_SHOTS = 'h104 >> 2;
  localparam int unsigned WORD_T0_WINDOW = 'h108 >> 2;
  localparam int unsigned WORD_T0_THRESHOLD = 'h10C >> 2;
  localparam int unsigned WORD_T0_NOMINAL = 'h110 >> 2;
  localparam int unsigned WORD_GATE_DELAY = 'h114 >> 2;
  localparam int unsigned WORD_DELAY_MIN = 'h118 >> 2;
  localparam int unsigned WORD_DELAY_MAX = 'h11C >> 2;
  localparam int unsigned WORD_TRACK_CTRL = 'h120 >> 2;
  localparam int unsigned WORD_TRACK_TARGET = 'h124 >> 2;
  localparam int unsigned WORD_TRACK_STEP = 'h128 >> 2;
  localparam int unsigned WORD_WEIGHT = 'h140 >> 2;
  localparam int unsigned WORD_COMBINE_SHIFT = 'h160 >> 2;
  localparam int unsigned WORD_NIR_GAIN = 'h164 >> 2;
  localparam int unsigned WORD_GAIN_STEP = 'h168 >> 2;
  localparam int unsigned WORD_FILT_SHIFT = 'h16C >> 2;
  localparam int unsigned WORD_SURF_FACTOR = 'h170 >> 2;
  localparam int unsigned WORD_SURF_WINDOW = 'h174 >> 2;
  localparam int unsigned WORD_LANE_OFFSET = 'h178 >> 2;
  localparam int unsigned WORD_BOT_BLANK = 'h180 >> 2;
  localparam int unsigned WORD_BOT_FACTOR = 'h184 >> 2;
  localparam int unsigned WORD_BOT_WIDTH = 'h188 >> 2;
  localparam int unsigned WORD_BOT_CONF_MIN = 'h18C >> 2;
  localparam int unsigned WORD_SHALLOW_LIMIT = 'h190 >> 2;
  localparam int unsigned WORD_DECAY_STEP = 'h194 >> 2;
  localparam int unsigned WORD_GROUP_INDEX = 'h198 >> 2;
  localparam int unsigned WORD_GREEN_TAIL = 'h19C >> 2;
  localparam int unsigned WORD_DECAY_MODE = 'h1A0 >> 2;
  localparam int unsigned WORD_COEF_GREEN = 'h200 >> 2;
  localparam int unsigned WORD_COEF_NIR = 'h280 >> 2;
  localparam int unsigned WORD_COUNTERS = 'h300 >> 2;

  // Index within an array register
  localparam int unsigned SELECT_W = 5;
  localparam int unsigned CHANNEL_SELECT_W = $clog2(CHANNELS);

  // STATUS bits
  localparam int unsigned STATUS_COMMIT_BUSY = 0;
  localparam int unsigned STATUS_COMMIT_ERR = 1;
  localparam int unsigned STATUS_IDLE = 2;
  localparam int unsigned STATUS_GAIN_BANK = 4;
  localparam int unsigned STATUS_GAIN_PENDING = 5;
  localparam int unsigned STATUS_DECAY_BANK = 6;
  localparam int unsigned STATUS_DECAY_PENDING = 7;
  localparam int unsigned STATUS_ACTIVE_GEN = 8;
  localparam int unsigned STATUS_STAGED_GEN = 12;

  // CTRL bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_COMMIT = 1;
  localparam int unsigned CTRL_CLEAR_COUNTERS = 2;

  // DECAY_MODE bits
  localparam int unsigned DECAY_MODE_REF = 0;
  localparam int unsigned DECAY_MODE_PHASE = 1;
  localparam int unsigned DECAY_MODE_LEAD = 8;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_CTRL,
    REG_STATUS,
    REG_SEQ_NEXT,
    REG_CH_ENABLE,
    REG_SHOTS,
    REG_T0_WINDOW,
    REG_T0_THRESHOLD,
    REG_T0_NOMINAL,
    REG_GATE_DELAY,
    REG_DELAY_MIN,
    REG_DELAY_MAX,
    REG_TRACK_CTRL,
    REG_TRACK_TARGET,
    REG_TRACK_STEP,
    REG_WEIGHT,
    REG_COMBINE_SHIFT,
    REG_NIR_GAIN,
    REG_GAIN_STEP,
    REG_FILT_SHIFT,
    REG_SURF_FACTOR,
    REG_SURF_WINDOW,
    REG_LANE_OFFSET,
    REG_BOT_BLANK,
    REG_BOT_FACTOR,
    REG_BOT_WIDTH,
    REG_BOT_CONF_MIN,
    REG_SHALLOW_LIMIT,
    REG_DECAY_STEP,
    REG_GROUP_INDEX,
    REG_GREEN_TAIL,
    REG_DECAY_MODE,
    REG_COEF_GREEN,
    REG_COEF_NIR,
    REG_COUNTER
  } reg_id_e;

  typedef struct packed {
    reg_id_e             id;
    logic [SELECT_W-1:0] select;
  } reg_sel_t;

  function automatic logic in_block(input logic [REG_WORD_W-1:0] word,
                                    input logic [REG_WORD_W-1:0] base,
                                    input logic [REG_WORD_W-1:0] entries);
    return word - base < entries;
  endfunction

  function automatic reg_sel_t decode(input logic [REG_WORD_W-1:0] word);
    reg_sel_t sel;
    sel.id     = REG_NONE;
    sel.select = '0;
    if (in_block(word, REG_WORD_W'(WORD_WEIGHT), REG_WORD_W'(CHANNELS))) begin
      sel.id     = REG_WEIGHT;
      sel.select = SELECT_W'(word - REG_WORD_W'(WORD_WEIGHT));
    end else if (in_block(word, REG_WORD_W'(WORD_COEF_GREEN), REG_WORD_W'(TAPS))) begin
      sel.id     = REG_COEF_GREEN;
      sel.select = SELECT_W'(word - REG_WORD_W'(WORD_COEF_GREEN));
    end else if (in_block(word, REG_WORD_W'(WORD_COEF_NIR), REG_WORD_W'(TAPS))) begin
      sel.id     = REG_COEF_NIR;
      sel.select = SELECT_W'(word - REG_WORD_W'(WORD_COEF_NIR));
    end else if (in_block(word, REG_WORD_W'(WORD_COUNTERS), REG_WORD_W'(COUNTERS))) begin
      sel.id     = REG_COUNTER;
      sel.select = SELECT_W'(word - REG_WORD_W'(WORD_COUNTERS));
    end else begin
      case (int'(word))
        WORD_ID:            sel.id = REG_ID;
        WORD_BUILD:         sel.id = REG_BUILD;
        WORD_CTRL:          sel.id = REG_CTRL;
        WORD_STATUS:        sel.id = REG_STATUS;
        WORD_SEQ_NEXT:      sel.id = REG_SEQ_NEXT;
        WORD_CH_ENABLE:     sel.id = REG_CH_ENABLE;
        WORD_SHOTS:         sel.id = REG_SHOTS;
        WORD_T0_WINDOW:     sel.id = REG_T0_WINDOW;
        WORD_T0_THRESHOLD:  sel.id = REG_T0_THRESHOLD;
        WORD_T0_NOMINAL:    sel.id = REG_T0_NOMINAL;
        WORD_GATE_DELAY:    sel.id = REG_GATE_DELAY;
        WORD_DELAY_MIN:     sel.id = REG_DELAY_MIN;
        WORD_DELAY_MAX:     sel.id = REG_DELAY_MAX;
        WORD_TRACK_CTRL:    sel.id = REG_TRACK_CTRL;
        WORD_TRACK_TARGET:  sel.id = REG_TRACK_TARGET;
        WORD_TRACK_STEP:    sel.id = REG_TRACK_STEP;
        WORD_COMBINE_SHIFT: sel.id = REG_COMBINE_SHIFT;
        WORD_NIR_GAIN:      sel.id = REG_NIR_GAIN;
        WORD_GAIN_STEP:     sel.id = REG_GAIN_STEP;
        WORD_FILT_SHIFT:    sel.id = REG_FILT_SHIFT;
        WORD_SURF_FACTOR:   sel.id = REG_SURF_FACTOR;
        WORD_SURF_WINDOW:   sel.id = REG_SURF_WINDOW;
        WORD_LANE_OFFSET:   sel.id = REG_LANE_OFFSET;
        WORD_BOT_BLANK:     sel.id = REG_BOT_BLANK;
        WORD_BOT_FACTOR:    sel.id = REG_BOT_FACTOR;
        WORD_BOT_WIDTH:     sel.id = REG_BOT_WIDTH;
        WORD_BOT_CONF_MIN:  sel.id = REG_BOT_CONF_MIN;
        WORD_SHALLOW_LIMIT: sel.id = REG_SHALLOW_LIMIT;
        WORD_DECAY_STEP:    sel.id = REG_DECAY_STEP;
        WORD_GROUP_INDEX:   sel.id = REG_GROUP_INDEX;
        WORD_GREEN_TAIL:    sel.id = REG_GREEN_TAIL;
        WORD_DECAY_MODE:    sel.id = REG_DECAY_MODE;
        default:            sel.id = REG_NONE;
      endcase
    end
    return sel;
  endfunction

  function automatic logic is_setting(input reg_id_e id);
    return id inside {[REG_CH_ENABLE : REG_COEF_NIR]};
  endfunction

  // --------------------------------------------------------------------------
  // Defaults
  // --------------------------------------------------------------------------

  function automatic place_set_t place_default(input logic [GEN_W-1:0] gen);
    place_set_t value;
    value              = '0;
    value.gen          = gen;
    value.ch_enable    = '1;
    value.shots        = COUNT_W'(1);
    value.t0_win_len   = T0_WIN_W'(64);
    value.t0_threshold = SAMPLE_W'(2048);
    value.gate_delay   = DELAY_W'(256);
    value.delay_max    = '1;
    return value;
  endfunction

  function automatic proc_set_t proc_default();
    proc_set_t value;
    value               = '0;
    value.ch_enable     = '1;
    value.weight        = {CHANNELS{WEIGHT_W'(1)}};
    value.nir_gain      = GAIN_W'(4096);
    value.surf_factor   = {NUM_LANES{FACTOR_W'(1024)}};
    value.surf_window   = WINDOW_W'(8);
    value.bot_blank     = BLANK_W'(24);
    value.bot_factor    = FACTOR_W'(1024);
    value.bot_width_min = WIDTH_W'(1);
    value.bot_width_max = WIDTH_W'(63);
    value.shallow_limit = 8'd3;
    value.group_index   = INDEX_W'(5_620_367);  // 1.34 in Q2.22
    value.tail_weight   = TAIL_WEIGHT_W'(80);
    value.tail_distance = TAIL_DISTANCE_W'(8);
    value.track_step    = DELAY_W'(64);
    value.track_hold    = HOLD_W'(8);
    return value;
  endfunction

  localparam proc_set_t PROC_DEFAULT = proc_default();

  // --------------------------------------------------------------------------
  // Control state
  // --------------------------------------------------------------------------

  place_set_t                   sw_place_q;
  proc_set_t                    sw_proc_q;
  place_set_t                   staged_place_q;
  proc_set_t                    staged_proc_q;
  proc_set_t                    active_proc_q;
  logic       [      GEN_W-1:0] active_gen_q;

  logic                         enable_q;
  logic                         commit_busy_q;
  logic                         commit_pending_q;
  logic                         commit_error_q;
  logic                         gain_bank_q;
  logic                         gain_swap_q;
  logic                         decay_bank_q;
  logic                         decay_swap_q;

  // --------------------------------------------------------------------------
  // Write decode
  // --------------------------------------------------------------------------

  reg_sel_t                     write_sel;
  logic       [AXIL_DATA_W-1:0] write_mask;
  logic       [AXIL_DATA_W-1:0] write_keep;
  logic       [AXIL_DATA_W-1:0] write_bits;
  logic                         write_setting;
  logic                         settings_locked;
  logic                         settings_write;
  logic                         ctrl_write;
  logic                         status_write;

  logic                         in_flight;
  logic                         disabled_idle;
  logic                         idle_commit;
  logic                         commit_step1;
  logic                         commit_step2;
  logic                         commit_request;

  assign write_sel = decode(axil_map_write_word);

  for (genvar lane = 0; lane < STRB_W; lane++) begin : g_write_mask
    assign write_mask[8*lane+:8] = {8{axil_map_write_strb[lane]}};
  end

  assign write_keep = ~write_mask;
  assign write_bits = axil_map_write_data & write_mask;

  // Settings stay locked from the COMMIT write until step 1. A write in the
  // cycle of step 1 reaches the software copy after the staged copy took it.
  assign settings_locked = commit_pending_q && !commit_step1;
  assign write_setting = is_setting(write_sel.id);
  assign settings_write = axil_map_write && write_setting && !settings_locked;
  assign ctrl_write = axil_map_write && write_sel.id == REG_CTRL && axil_map_write_strb[0];
  assign status_write = axil_map_write && write_sel.id == REG_STATUS && axil_map_write_strb[0];

  assign map_axil_write_ok = write_sel.id == REG_CTRL || write_sel.id == REG_STATUS ||
                             (write_setting && !settings_locked);

  assign commit_request = ctrl_write && axil_map_write_data[CTRL_COMMIT];
  assign map_counters_clear = ctrl_write && axil_map_write_data[CTRL_CLEAR_COUNTERS];

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------

  // While disabled and with no shot in flight, a pending commit takes both
  // steps at once and the nav FIFO is emptied. The end-of-gate pulse counts
  // as a shot in flight because the packer has not yet seen it.
  assign in_flight = !capture_regs_idle || packer_map_busy;
  assign disabled_idle = !enable_q && !in_flight;
  assign idle_commit = commit_busy_q && disabled_idle;
  assign commit_step1 = commit_pending_q && (capture_regs_commit_step1 || idle_commit);
  assign commit_step2 = (commit_busy_q && !commit_pending_q && capture_regs_commit_step2) ||
                        idle_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (ctrl_write) begin
      enable_q <= axil_map_write_data[CTRL_ENABLE];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_busy_q <= 1'b0;
    end else if ((commit_request && !commit_busy_q) || commit_step2) begin
      commit_busy_q <= !commit_step2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
    end else if ((commit_request && !commit_busy_q) || commit_step1) begin
      commit_pending_q <= !commit_step1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_error_q <= 1'b0;
    end else if ((commit_request && commit_busy_q) ||
                 (status_write && axil_map_write_data[STATUS_COMMIT_ERR])) begin
      commit_error_q <= commit_request;
    end
  end

  // --------------------------------------------------------------------------
  // Table banks
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_swap_q <= 1'b0;
      gain_bank_q <= 1'b0;
    end else if (axil_map_gain_written || commit_step2) begin
      gain_swap_q <= !commit_step2;
      gain_bank_q <= gain_bank_q ^ (commit_step2 && gain_swap_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decay_swap_q <= 1'b0;
      decay_bank_q <= 1'b0;
    end else if (axil_map_decay_written || commit_step2) begin
      decay_swap_q <= !commit_step2;
      decay_bank_q <= decay_bank_q ^ (commit_step2 && decay_swap_q);
    end
  end

  // --------------------------------------------------------------------------
  // Software copy
  // --------------------------------------------------------------------------

  // The software placement copy carries the generation that step 1 will give
  // the staged copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_place_q <= place_default(GEN_W'(1));
      sw_proc_q  <= PROC_DEFAULT;
    end else if (settings_write || commit_step1) begin
      if (commit_step1) begin
        sw_place_q.gen <= sw_place_q.gen + 1'b1;
      end
      if (settings_write) begin
        case (write_sel.id)
          REG_CH_ENABLE: begin
            sw_place_q.ch_enable <= sw_place_q.ch_enable & write_keep[CHANNELS-1:0] |
                                    write_bits[CHANNELS-1:0];
            sw_proc_q.ch_enable  <= sw_place_q.ch_enable & write_keep[CHANNELS-1:0] |
                                    write_bits[CHANNELS-1:0];
          end
          REG_SHOTS: begin
            sw_place_q.shots <= sw_place_q.shots & write_keep[COUNT_W-1:0] |
                                write_bits[COUNT_W-1:0];
          end
          REG_T0_WINDOW: begin
            sw_place_q.t0_win_start <= sw_place_q.t0_win_start & write_keep[T0_WIN_W-1:0] |
                                       write_bits[T0_WIN_W-1:0];
            sw_place_q.t0_win_len   <= sw_place_q.t0_win_len & write_keep[16+:T0_WIN_W] |
                                       write_bits[16+:T0_WIN_W];
          end
          REG_T0_THRESHOLD: begin
            sw_place_q.t0_threshold <= sw_place_q.t0_threshold & write_keep[SAMPLE_W-1:0] |
                                       write_bits[SAMPLE_W-1:0];
          end
          REG_T0_NOMINAL: begin
            sw_place_q.t0_nominal <= sw_place_q.t0_nominal & write_keep[DELAY_W-1:0] |
                                     write_bits[DELAY_W-1:0];
          end
          REG_GATE_DELAY: begin
            sw_place_q.gate_delay <= sw_place_q.gate_delay & write_keep[DELAY_W-1:0] |
                                     write_bits[DELAY_W-1:0];
          end
          REG_DELAY_MIN: begin
            sw_place_q.delay_min <= sw_place_q.delay_min & write_keep[DELAY_W-1:0] |
                                    write_bits[DELAY_W-1:0];
          end
          REG_DELAY_MAX: begin
            sw_place_q.delay_max <= sw_place_q.delay_max & write_keep[DELAY_W-1:0] |
                                    write_bits[DELAY_W-1:0];
          end
          REG_TRACK_CTRL: begin
            sw_place_q.track_enable <= sw_place_q.track_enable & write_keep[0] | write_bits[0];
            sw_proc_q.track_hold    <= sw_proc_q.track_hold & write_keep[8+:HOLD_W] |
                                       write_bits[8+:HOLD_W];
          end
          REG_TRACK_TARGET: begin
            sw_proc_q.track_target <= sw_proc_q.track_target & write_keep[POS_W-1:0] |
                                      write_bits[POS_W-1:0];
          end
          REG_TRACK_STEP: begin
            sw_proc_q.track_step <= sw_proc_q.track_step & write_keep[DELAY_W-1:0] |
                                    write_bits[DELAY_W-1:0];
          end
          REG_WEIGHT: begin
            sw_proc_q.weight[write_sel.select[CHANNEL_SELECT_W-1:0]] <=
                sw_proc_q.weight[write_sel.select[CHANNEL_SELECT_W-1:0]] &
                write_keep[WEIGHT_W-1:0] | write_bits[WEIGHT_W-1:0];
          end
          REG_COMBINE_SHIFT: begin
            sw_proc_q.combine_shift <= sw_proc_q.combine_shift & write_keep[SHIFT_W-1:0] |
                                       write_bits[SHIFT_W-1:0];
          end
          REG_NIR_GAIN: begin
            sw_proc_q.nir_gain <= sw_proc_q.nir_gain & write_keep[GAIN_W-1:0] |
                                  write_bits[GAIN_W-1:0];
          end
          REG_GAIN_STEP: begin
            sw_proc_q.gain_step <= sw_proc_q.gain_step & write_keep[1:0] | write_bits[1:0];
          end
          REG_FILT_SHIFT: begin
            sw_proc_q.filt_shift[LANE_GREEN] <=
                sw_proc_q.filt_shift[LANE_GREEN] & write_keep[SHIFT_W-1:0] |
                write_bits[SHIFT_W-1:0];
            sw_proc_q.filt_shift[LANE_NIR] <=
                sw_proc_q.filt_shift[LANE_NIR] & write_keep[8+:SHIFT_W] | write_bits[8+:SHIFT_W];
          end
          REG_SURF_FACTOR: begin
            sw_proc_q.surf_factor[LANE_GREEN] <=
                sw_proc_q.surf_factor[LANE_GREEN] & write_keep[FACTOR_W-1:0] |
                write_bits[FACTOR_W-1:0];
            sw_proc_q.surf_factor[LANE_NIR] <=
                sw_proc_q.surf_factor[LANE_NIR] & write_keep[16+:FACTOR_W] |
                write_bits[16+:FACTOR_W];
          end
          REG_SURF_WINDOW: begin
            sw_proc_q.surf_window <= sw_proc_q.surf_window & write_keep[WINDOW_W-1:0] |
                                     write_bits[WINDOW_W-1:0];
          end
          REG_LANE_OFFSET: begin
            sw_proc_q.lane_offset[LANE_GREEN] <=
                sw_proc_q.lane_offset[LANE_GREEN] & write_keep[OFFSET_W-1:0] |
                write_bits[OFFSET_W-1:0];
            sw_proc_q.lane_offset[LANE_NIR] <=
                sw_proc_q.lane_offset[LANE_NIR] & write_keep[16+:OFFSET_W] |
                write_bits[16+:OFFSET_W];
          end
          REG_BOT_BLANK: begin
            sw_proc_q.bot_blank <= sw_proc_q.bot_blank & write_keep[BLANK_W-1:0] |
                                   write_bits[BLANK_W-1:0];
          end
          REG_BOT_FACTOR: begin
            sw_proc_q.bot_factor <= sw_proc_q.bot_factor & write_keep[FACTOR_W-1:0] |
                                    write_bits[FACTOR_W-1:0];
          end
          REG_BOT_WIDTH: begin
            sw_proc_q.bot_width_min <= sw_proc_q.bot_width_min & write_keep[WIDTH_W-1:0] |
                                       write_bits[WIDTH_W-1:0];
            sw_proc_q.bot_width_max <= sw_proc_q.bot_width_max & write_keep[8+:WIDTH_W] |
                                       write_bits[8+:WIDTH_W];
          end
          REG_BOT_CONF_MIN: begin
            sw_proc_q.bot_conf_min <= sw_proc_q.bot_conf_min & write_keep[CONF_W-1:0] |
                                      write_bits[CONF_W-1:0];
          end
          REG_SHALLOW_LIMIT: begin
            sw_proc_q.shallow_limit <= sw_proc_q.shallow_limit & write_keep[7:0] | write_bits[7:0];
          end
          REG_DECAY_STEP: begin
            sw_proc_q.decay_step <= sw_proc_q.decay_step & write_keep[1:0] | write_bits[1:0];
          end
          REG_GROUP_INDEX: begin
            sw_proc_q.group_index <= sw_proc_q.group_index & write_keep[INDEX_W-1:0] |
                                     write_bits[INDEX_W-1:0];
          end
          REG_GREEN_TAIL: begin
            sw_proc_q.tail_weight <= sw_proc_q.tail_weight & write_keep[TAIL_WEIGHT_W-1:0] |
                                     write_bits[TAIL_WEIGHT_W-1:0];
            sw_proc_q.tail_distance <=
                sw_proc_q.tail_distance & write_keep[16+:TAIL_DISTANCE_W] |
                write_bits[16+:TAIL_DISTANCE_W];
          end
          REG_DECAY_MODE: begin
            sw_proc_q.decay_mode.ref_level <=
                sw_proc_q.decay_mode.ref_level & write_keep[DECAY_MODE_REF] |
                write_bits[DECAY_MODE_REF];
            sw_proc_q.decay_mode.phase <=
                sw_proc_q.decay_mode.phase & write_keep[DECAY_MODE_PHASE] |
                write_bits[DECAY_MODE_PHASE];
            sw_proc_q.decay_mode.lead <=
                sw_proc_q.decay_mode.lead & write_keep[DECAY_MODE_LEAD+:LEAD_W] |
                write_bits[DECAY_MODE_LEAD+:LEAD_W];
          end
          REG_COEF_GREEN: begin
            for (int tap = 0; tap < TAPS; tap++) begin
              if (write_sel.select == SELECT_W'(tap)) begin
                sw_proc_q.coef[LANE_GREEN][tap] <= sw_proc_q.coef[LANE_GREEN][tap] &
                                                   write_keep[COEF_W-1:0] | write_bits[COEF_W-1:0];
              end
            end
          end
          REG_COEF_NIR: begin
            for (int tap = 0; tap < TAPS; tap++) begin
              if (write_sel.select == SELECT_W'(tap)) begin
                sw_proc_q.coef[LANE_NIR][tap] <= sw_proc_q.coef[LANE_NIR][tap] &
                                                   write_keep[COEF_W-1:0] | write_bits[COEF_W-1:0];
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Staged and active copies
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_place_q <= place_default('0);
      staged_proc_q  <= PROC_DEFAULT;
    end else if (commit_step1) begin
      staged_place_q <= sw_place_q;
      staged_proc_q  <= sw_proc_q;
    end
  end

  // Both steps in one cycle take the software copy straight through
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_proc_q <= PROC_DEFAULT;
      active_gen_q  <= '0;
    end else if (commit_step2) begin
      active_proc_q <= commit_step1 ? sw_proc_q : staged_proc_q;
      active_gen_q  <= commit_step1 ? sw_place_q.gen : staged_place_q.gen;
    end
  end

  // --------------------------------------------------------------------------
  // Read mux
  // --------------------------------------------------------------------------

  reg_sel_t                   read_sel;
  logic     [AXIL_DATA_W-1:0] status;

  always_comb begin
    status                           = '0;
    status[STATUS_COMMIT_BUSY]       = commit_busy_q;
    status[STATUS_COMMIT_ERR]        = commit_error_q;
    status[STATUS_IDLE]              = !in_flight;
    status[STATUS_GAIN_BANK]         = gain_bank_q;
    status[STATUS_GAIN_PENDING]      = gain_swap_q;
    status[STATUS_DECAY_BANK]        = decay_bank_q;
    status[STATUS_DECAY_PENDING]     = decay_swap_q;
    status[STATUS_ACTIVE_GEN+:GEN_W] = active_gen_q;
    status[STATUS_STAGED_GEN+:GEN_W] = staged_place_q.gen;
  end

  assign read_sel = decode(axil_map_read_word);

  // Neither array has a power-of-two length, so the index is compared
  // against each entry rather than used as a select
  logic [NUM_LANES-1:0][COEF_W-1:0] coef_read;
  logic [COUNTER_W-1:0]             counter_read;

  always_comb begin
    coef_read    = '0;
    counter_read = '0;
    for (int tap = 0; tap < TAPS; tap++) begin
      if (read_sel.select == SELECT_W'(tap)) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          coef_read[lane] = sw_proc_q.coef[lane][tap];
        end
      end
    end
    for (int index = 0; index < COUNTERS; index++) begin
      if (read_sel.select == SELECT_W'(index)) begin
        counter_read = counters_map_value[index];
      end
    end
  end

  always_comb begin
    map_axil_read_data = '0;
    map_axil_read_ok   = read_sel.id != REG_NONE;
    case (read_sel.id)
      REG_ID:            map_axil_read_data = ID_VALUE;
      REG_BUILD:         map_axil_read_data = BUILD_VALUE;
      REG_CTRL:          map_axil_read_data[CTRL_ENABLE] = enable_q;
      REG_STATUS:        map_axil_read_data = status;
      REG_SEQ_NEXT:      map_axil_read_data = counters_map_seq_next;
      REG_CH_ENABLE:     map_axil_read_data[CHANNELS-1:0] = sw_place_q.ch_enable;
      REG_SHOTS:         map_axil_read_data[COUNT_W-1:0] = sw_place_q.shots;
      REG_T0_WINDOW: begin
        map_axil_read_data[T0_WIN_W-1:0] = sw_place_q.t0_win_start;
        map_axil_read_data[16+:T0_WIN_W] = sw_place_q.t0_win_len;
      end
      REG_T0_THRESHOLD:  map_axil_read_data[SAMPLE_W-1:0] = sw_place_q.t0_threshold;
      REG_T0_NOMINAL:    map_axil_read_data[DELAY_W-1:0] = sw_place_q.t0_nominal;
      REG_GATE_DELAY:    map_axil_read_data[DELAY_W-1:0] = sw_place_q.gate_delay;
      REG_DELAY_MIN:     map_axil_read_data[DELAY_W-1:0] = sw_place_q.delay_min;
      REG_DELAY_MAX:     map_axil_read_data[DELAY_W-1:0] = sw_place_q.delay_max;
      REG_TRACK_CTRL: begin
        map_axil_read_data[0]         = sw_place_q.track_enable;
        map_axil_read_data[8+:HOLD_W] = sw_proc_q.track_hold;
      end
      REG_TRACK_TARGET:  map_axil_read_data[POS_W-1:0] = sw_proc_q.track_target;
      REG_TRACK_STEP:    map_axil_read_data[DELAY_W-1:0] = sw_proc_q.track_step;
      REG_WEIGHT: begin
        map_axil_read_data[WEIGHT_W-1:0] = sw_proc_q.weight[read_sel.select[CHANNEL_SELECT_W-1:0]];
      end
      REG_COMBINE_SHIFT: map_axil_read_data[SHIFT_W-1:0] = sw_proc_q.combine_shift;
      REG_NIR_GAIN:      map_axil_read_data[GAIN_W-1:0] = sw_proc_q.nir_gain;
      REG_GAIN_STEP:     map_axil_read_data[1:0] = sw_proc_q.gain_step;
      REG_FILT_SHIFT: begin
        map_axil_read_data[SHIFT_W-1:0] = sw_proc_q.filt_shift[LANE_GREEN];
        map_axil_read_data[8+:SHIFT_W]  = sw_proc_q.filt_shift[LANE_NIR];
      end
      REG_SURF_FACTOR: begin
        map_axil_read_data[FACTOR_W-1:0] = sw_proc_q.surf_factor[LANE_GREEN];
        map_axil_read_data[16+:FACTOR_W] = sw_proc_q.surf_factor[LANE_NIR];
      end
      REG_SURF_WINDOW:   map_axil_read_data[WINDOW_W-1:0] = sw_proc_q.surf_window;
      REG_LANE_OFFSET: begin
        map_axil_read_data[OFFSET_W-1:0] = sw_proc_q.lane_offset[LANE_GREEN];
        map_axil_read_data[16+:OFFSET_W] = sw_proc_q.lane_offset[LANE_NIR];
      end
      REG_BOT_BLANK:     map_axil_read_data[BLANK_W-1:0] = sw_proc_q.bot_blank;
      REG_BOT_FACTOR:    map_axil_read_data[FACTOR_W-1:0] = sw_proc_q.bot_factor;
      REG_BOT_WIDTH: begin
        map_axil_read_data[WIDTH_W-1:0] = sw_proc_q.bot_width_min;
        map_axil_read_data[8+:WIDTH_W]  = sw_proc_q.bot_width_max;
      end
      REG_BOT_CONF_MIN:  map_axil_read_data[CONF_W-1:0] = sw_proc_q.bot_conf_min;
      REG_SHALLOW_LIMIT: map_axil_read_data[7:0] = sw_proc_q.shallow_limit;
      REG_DECAY_STEP:    map_axil_read_data[1:0] = sw_proc_q.decay_step;
      REG_GROUP_INDEX:   map_axil_read_data[INDEX_W-1:0] = sw_proc_q.group_index;
      REG_GREEN_TAIL: begin
        map_axil_read_data[TAIL_WEIGHT_W-1:0]  = sw_proc_q.tail_weight;
        map_axil_read_data[16+:TAIL_DISTANCE_W] = sw_proc_q.tail_distance;
      end
      REG_DECAY_MODE: begin
        map_axil_read_data[DECAY_MODE_REF] = sw_proc_q.decay_mode.ref_level;
        map_axil_read_data[DECAY_MODE_PHASE] = sw_proc_q.decay_mode.phase;
        map_axil_read_data[DECAY_MODE_LEAD+:LEAD_W] = sw_proc_q.decay_mode.lead;
      end
      REG_COEF_GREEN:    map_axil_read_data[COEF_W-1:0] = coef_read[LANE_GREEN];
      REG_COEF_NIR:      map_axil_read_data[COEF_W-1:0] = coef_read[LANE_NIR];
      REG_COUNTER:       map_axil_read_data = counter_read;
      default:           map_axil_read_data = '0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign map_axil_commit_busy        = commit_busy_q;
  assign map_axil_gain_swap          = commit_step2 && gain_swap_q;
  assign map_axil_decay_swap         = commit_step2 && decay_swap_q;
  assign regs_gain_table_bank        = gain_bank_q;
  assign regs_bottom_table_bank      = decay_bank_q;
  assign regs_capture_enable         = enable_q;
  assign regs_capture_commit_pending = commit_pending_q;
  assign regs_capture_place_sw       = sw_place_q;
  assign regs_capture_place_staged   = staged_place_q;
  assign regs_proc                   = active_proc_q;
  assign regs_range_flush            = disabled_idle;

endmodule
