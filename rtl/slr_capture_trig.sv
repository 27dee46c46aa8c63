// ============================================================================
// slr_capture_trig.sv : trigger edge, sequence number and setting copy
// ============================================================================

module slr_capture_trig
  import slr_pkg::*;
  import slr_capture_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  cycle_t                    now,
    input  logic       [CHANNELS-1:0] adc_trigger,
    input  logic       [   TOD_W-1:0] tod_time,
    input  logic                      regs_capture_enable,
    input  logic                      regs_capture_commit_pending,
    input  place_set_t                regs_capture_place_sw,
    input  place_set_t                regs_capture_place_staged,
    input  logic                      queue_trig_full,
    output logic                      trig_queue_accept,
    output logic                      trig_queue_alloc_s1,
    output shot_trig_t                trig_queue_shot_s1,
    output t0_search_t                trig_t0_search_s1,
    output logic                      capture_regs_commit_step1,
    output logic                      shot_seq_valid,
    output logic       [   SEQ_W-1:0] shot_seq_number,
    output logic                      trig_event_accepted,
    output logic                      trig_event_overrun,
    output logic                      trig_event_skew
);

  // --------------------------------------------------------------------------
  // Trigger edge
  // --------------------------------------------------------------------------

  logic [CHANNELS-1:0] trigger_level_q;
  logic [CHANNELS-1:0] trigger_rise;
  logic                trigger_counted;
  logic                trigger_accepted;
  logic                trigger_overrun;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_level_q <= '0;
    end else begin
      trigger_level_q <= adc_trigger;
    end
  end

  assign trigger_rise      = adc_trigger & ~trigger_level_q;
  assign trigger_counted   = trigger_rise[0] && regs_capture_enable;
  assign trigger_accepted  = trigger_counted && !queue_trig_full;
  assign trigger_overrun   = trigger_counted && queue_trig_full;

  assign trig_queue_accept = trigger_accepted;

  // --------------------------------------------------------------------------
  // Setting copy and accumulation index
  // --------------------------------------------------------------------------

  logic       [  SEQ_W-1:0] seq_q;
  logic       [    K_W-1:0] k_q;
  logic                     commit_marked;
  place_set_t               copy;
  logic       [COUNT_W-1:0] shots_clamped;
  logic                     sequence_last;
  logic                     skew;

  assign commit_marked = regs_capture_commit_pending && (k_q == '0);
  assign copy          = commit_marked ? regs_capture_place_sw : regs_capture_place_staged;

  always_comb begin
    if (copy.shots == '0) begin
      shots_clamped = COUNT_W'(1);
    end else if (copy.shots > COUNT_W'(MAX_SHOTS)) begin
      shots_clamped = COUNT_W'(MAX_SHOTS);
    end else begin
      shots_clamped = copy.shots;
    end
  end

  assign sequence_last = (COUNT_W'(k_q) == shots_clamped - COUNT_W'(1));
  assign skew          = |(copy.ch_enable & ~trigger_rise);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (trigger_counted) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // A sequence restarts at k = 0 after any cycle with ENABLE low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_q <= '0;
    end else if (!regs_capture_enable) begin
      k_q <= '0;
    end else if (trigger_accepted) begin
      k_q <= sequence_last ? '0 : k_q + K_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Trigger stage
  // --------------------------------------------------------------------------

  logic [WIN_LAST_W-1:0] win_last;

  assign win_last = WIN_LAST_W'(copy.t0_win_start)
                  + ((copy.t0_win_len == '0) ? '0 : WIN_LAST_W'(copy.t0_win_len - T0_WIN_W'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_queue_alloc_s1       <= 1'b0;
      capture_regs_commit_step1 <= 1'b0;
      shot_seq_valid            <= 1'b0;
      shot_seq_number           <= '0;
      trig_event_accepted       <= 1'b0;
      trig_event_overrun        <= 1'b0;
      trig_event_skew           <= 1'b0;
    end else begin
      trig_queue_alloc_s1       <= trigger_accepted;
      capture_regs_commit_step1 <= trigger_accepted && commit_marked;
      shot_seq_valid            <= trigger_counted;
      trig_event_accepted       <= trigger_accepted;
      trig_event_overrun        <= trigger_overrun;
      trig_event_skew           <= trigger_accepted && skew;
      if (trigger_counted) begin
        shot_seq_number <= seq_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trigger_accepted) begin
      trig_queue_shot_s1.gen          <= copy.gen;
      trig_queue_shot_s1.ch_enable    <= copy.ch_enable;
      trig_queue_shot_s1.shots        <= shots_clamped;
      trig_queue_shot_s1.gate_delay   <= copy.gate_delay;
      trig_queue_shot_s1.delay_min    <= copy.delay_min;
      trig_queue_shot_s1.delay_max    <= copy.delay_max;
      trig_queue_shot_s1.track_enable <= copy.track_enable;
      trig_queue_shot_s1.marked       <= commit_marked;
      trig_queue_shot_s1.seq          <= seq_q;
      trig_queue_shot_s1.tod          <= tod_time;
      trig_queue_shot_s1.k            <= k_q;
      trig_queue_shot_s1.trig_skew    <= skew;
      trig_t0_search_s1.trig_cycle    <= now;
      trig_t0_search_s1.win_start     <= copy.t0_win_start;
      trig_t0_search_s1.win_last      <= win_last;
      trig_t0_search_s1.threshold     <= copy.t0_threshold;
      trig_t0_search_s1.nominal       <= copy.t0_nominal;
    end
  end

endmodule
