// ============================================================================
// slr_bottom.sv : bottom detector
// ============================================================================

module slr_bottom
  import slr_pkg::*;
  import slr_bottom_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Only the bottom settings and lane offsets are read from the set
    /* verilator lint_off UNUSEDSIGNAL */
    input  proc_set_t                      regs_bottom_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           regs_bottom_table_bank,
    input  table_req_t                     regs_bottom_table_req,
    output table_rsp_t                     bottom_regs_table_rsp,
    input  logic                           mfilt_bottom_valid,
    // The search reads both lanes' samples, the green gain and the green noise only
    /* verilator lint_off UNUSEDSIGNAL */
    input  filt_beat_t                     mfilt_bottom_beat,
    input  lane_desc_t                     mfilt_bottom_desc,
    input  surf_start_t    [NUM_LANES-1:0] surf_bottom_start,
    input  logic                           surf_bottom_valid,
    input  surf_result_t                   surf_bottom_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           bottom_regs_valid,
    output bottom_result_t                 bottom_regs_result
);

  localparam int unsigned OFFSET_SUM_W = OFFSET_W + 2;
  localparam int unsigned HALF_BIN = 128;
  localparam int unsigned SHIFT_SUM_W = OFFSET_SUM_W - FRAC_W;
  localparam logic signed [SHIFT_SUM_W-1:0] SHIFT_HIGH = SHIFT_SUM_W'(START_SHIFT_MAX);
  localparam logic signed [SHIFT_SUM_W-1:0] SHIFT_LOW = -SHIFT_SUM_W'(START_SHIFT_MAX);
  // One bit above the gate, so the stream reaches the bin after the gate's
  // last bin, which the phase reads
  localparam int unsigned TABLE_BIN_W = GATE_BIN_W + 1;

  if (BOTTOM_LATENCY > BOTTOM_LATENCY_MAX) begin : g_bad_latency
    $error("slr_bottom: latency %0d is over %0d", BOTTOM_LATENCY, BOTTOM_LATENCY_MAX);
  end

  typedef struct packed {
    logic [BLANK_W-1:0]                 blank;
    logic [FACTOR_W-1:0]                factor;
    logic [WIDTH_W-1:0]                 width_min;
    logic [WIDTH_W-1:0]                 width_max;
    logic [CONF_W-1:0]                  conf_min;
    logic [SHALLOW_W-1:0]               shallow_limit;
    logic [1:0]                         decay_step;
    logic [OFFSET_W-1:0]                offset;
    logic signed [SHIFT_BINS_W-1:0]     shift;
    logic signed [ORIGIN_SHIFT_W-1:0]   origin_shift;
    logic [NUM_LANES-1:0][OFFSET_W-1:0] lane_offset;
    logic [TAIL_WEIGHT_W-1:0]           tail_weight;
    logic [TAIL_DISTANCE_W-1:0]         tail_distance;
    decay_mode_t                        mode;
  } bottom_set_t;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  logic                                            gate_start;
  logic                                            gate_busy_q;
  logic                                            unit_busy;
  logic signed [OFFSET_SUM_W-1:0]                  lead_term;
  logic signed [OFFSET_SUM_W-1:0]                  offset_sum;
  logic signed [ SHIFT_SUM_W-1:0]                  offset_shift;
  bottom_set_t                                     settings_next;
  bottom_set_t                                     settings_q;

  logic                                            line_start_event_valid;
  logic        [ GATE_BEAT_W-1:0]                  line_start_event_beat;
  logic                                            line_table_start;
  logic                                            line_table_stop;
  logic                                            line_thr_valid;
  logic        [BEAT_SAMPLES-1:0][     GAIN_W-1:0] line_thr_gain;
  logic        [BEAT_SAMPLES-1:0][      AMP_W-1:0] line_resid_amp;
  logic                                            line_resid_valid;
  logic                                            line_resid_first;
  logic                                            line_resid_last;
  logic        [ GATE_BEAT_W-1:0]                  line_resid_beat;
  logic        [BEAT_SAMPLES-1:0][     FILT_W-1:0] line_resid_sample;
  logic        [BEAT_SAMPLES-1:0][    TABLE_W-1:0] line_resid_decay;
  logic        [GATE_CYCLE_W-1:0]                  line_start_cycle;
  fit_sample_t                                     line_start_sample;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            start_phase_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  phase_t                                          start_phase;

  logic                                            start_found;
  logic        [  LANE_IDX_W-1:0]                  start_lane;
  logic        [  GATE_BIN_W-1:0]                  start_bin;
  logic        [    REGION_W-1:0]                  start_region;
  logic        [ TABLE_BIN_W-1:0]                  table_origin;

  // The stream is aligned by the line, so its valid is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            table_line_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [BEAT_SAMPLES-1:0][    TABLE_W-1:0] table_line_decay;
  logic        [BEAT_SAMPLES-1:0][THRESHOLD_W-1:0] thr_resid_threshold;

  logic                                            resid_cand_valid;
  resid_beat_t                                     resid_cand_beat;
  logic        [    MERGED_W-1:0]                  cand_select_merged;
  logic                                            cand_list_valid_next;
  logic        [      FILT_W-1:0]                  cand_list_amp_next;
  logic                                            cand_list_valid;
  entry_t                                          cand_list_entry;
  logic                                            cand_list_done;
  logic        [LIST_ENTRIES-1:0]                  list_select_valid;
  entry_t      [LIST_ENTRIES-1:0]                  list_select_entry;
  logic                                            list_select_done;
  logic        [   NUM_LANES-1:0][      POS_W-1:0] surf_pos;
  logic        [   NUM_LANES-1:0]                  surf_edge;

  // --------------------------------------------------------------------------
  // Gate settings
  // --------------------------------------------------------------------------

  // The unit keeps its own copy, taken in every cycle in which no gate is in
  // the unit, so a gate is processed with the set that was active before its
  // first beat.
  assign gate_start = mfilt_bottom_valid && mfilt_bottom_beat.first;
  assign unit_busy  = mfilt_bottom_valid || gate_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_busy_q <= 1'b0;
    end else if (gate_start) begin
      gate_busy_q <= 1'b1;
    end else if (bottom_regs_valid) begin
      gate_busy_q <= 1'b0;
    end
  end

  // NIR surface bin moved into the green lane and k bins ahead,
  // floor((o_nir - o_green + 128) / 256) - k, taken as one sum with 128 - 256 k
  always_comb begin
    lead_term = signed'(OFFSET_SUM_W'(HALF_BIN))
                - signed'(OFFSET_SUM_W'({regs_bottom_settings.decay_mode.lead, FRAC_W'(0)}));
    offset_sum = OFFSET_SUM_W'(signed'(regs_bottom_settings.lane_offset[LANE_NIR]))
                 - OFFSET_SUM_W'(signed'(regs_bottom_settings.lane_offset[LANE_GREEN]))
                 + lead_term;
    offset_shift = SHIFT_SUM_W'(offset_sum >>> FRAC_W);

    settings_next.blank = regs_bottom_settings.bot_blank;
    settings_next.factor = regs_bottom_settings.bot_factor;
    settings_next.width_min = regs_bottom_settings.bot_width_min;
    settings_next.width_max = regs_bottom_settings.bot_width_max;
    settings_next.conf_min = regs_bottom_settings.bot_conf_min;
    settings_next.shallow_limit = regs_bottom_settings.shallow_limit;
    settings_next.decay_step = regs_bottom_settings.decay_step;
    settings_next.offset = regs_bottom_settings.lane_offset[LANE_GREEN];
    settings_next.lane_offset = regs_bottom_settings.lane_offset;
    settings_next.tail_weight = regs_bottom_settings.tail_weight;
    settings_next.tail_distance = regs_bottom_settings.tail_distance;
    settings_next.mode = regs_bottom_settings.decay_mode;
    if (offset_shift > SHIFT_HIGH) begin
      settings_next.shift = SHIFT_BINS_W'(SHIFT_HIGH);
    end else if (offset_shift < SHIFT_LOW) begin
      settings_next.shift = SHIFT_BINS_W'(SHIFT_LOW);
    end else begin
      settings_next.shift = SHIFT_BINS_W'(offset_shift);
    end

    // Phase origin s + k of an NIR start inside the gate
    settings_next.origin_shift = ORIGIN_SHIFT_W'(settings_next.shift)
                                 + signed'(ORIGIN_SHIFT_W'(regs_bottom_settings.decay_mode.lead));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_q <= '0;
    end else if (!unit_busy) begin
      settings_q <= settings_next;
    end
  end

  // --------------------------------------------------------------------------
  // Delay line and start
  // --------------------------------------------------------------------------

  slr_bottom_line u_line (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .mfilt_line_valid      (mfilt_bottom_valid),
      .mfilt_line_first      (mfilt_bottom_beat.first),
      .mfilt_line_last       (mfilt_bottom_beat.last),
      .mfilt_line_sample     (mfilt_bottom_beat.sample[LANE_GREEN]),
      .mfilt_line_gain       (mfilt_bottom_beat.green_gain),
      .mfilt_line_nir        (mfilt_bottom_beat.sample[LANE_NIR]),
      .regs_line_mode        (settings_q.mode),
      .start_line_found      (start_found),
      .start_line_bin        (start_bin),
      .start_line_region     (start_region),
      .start_line_phase      (start_phase),
      .table_line_decay      (table_line_decay),
      .line_start_event_valid(line_start_event_valid),
      .line_start_event_beat (line_start_event_beat),
      .line_start_cycle      (line_start_cycle),
      .line_start_sample     (line_start_sample),
      .line_table_start      (line_table_start),
      .line_table_stop       (line_table_stop),
      .line_thr_valid        (line_thr_valid),
      .line_thr_gain         (line_thr_gain),
      .line_resid_amp        (line_resid_amp),
      .line_resid_decay      (line_resid_decay),
      .line_resid_valid      (line_resid_valid),
      .line_resid_first      (line_resid_first),
      .line_resid_last       (line_resid_last),
      .line_resid_beat       (line_resid_beat),
      .line_resid_sample     (line_resid_sample)
  );

  slr_bottom_start u_start (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .line_start_gate         (gate_start),
      .regs_start_shift        (settings_q.shift),
      .regs_start_origin_shift (settings_q.origin_shift),
      .regs_start_lead         (settings_q.mode.lead),
      .regs_start_phase        (settings_q.mode.phase),
      .regs_start_blank        (settings_q.blank),
      .regs_start_offset       (settings_q.lane_offset),
      .regs_start_tail_weight  (settings_q.tail_weight),
      .regs_start_tail_distance(settings_q.tail_distance),
      .surf_start_event        (surf_bottom_start),
      .line_start_event_valid  (line_start_event_valid),
      .line_start_event_beat   (line_start_event_beat),
      .line_start_cycle        (line_start_cycle),
      .line_start_sample       (line_start_sample),
      .start_found             (start_found),
      .start_lane              (start_lane),
      .start_bin               (start_bin),
      .start_region            (start_region),
      .start_phase_ready       (start_phase_ready),
      .start_phase             (start_phase)
  );

  // --------------------------------------------------------------------------
  // Decay table
  // --------------------------------------------------------------------------

  // The stream counts beats from the start beat, so the reader subtracts
  // only the start slot from a bin. A full start bin as the origin gave the
  // reader's address path a wide subtractor.
  assign table_origin = TABLE_BIN_W'(start_bin[SLOT_W-1:0]);

  slr_table_rd #(
      .BIN_W(TABLE_BIN_W)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_active      (regs_bottom_table_bank),
      .stream_start     (line_table_start),
      .stream_origin    (table_origin),
      .stream_step_log2 (settings_q.decay_step),
      .stream_first_beat('0),
      .stream_stop      (line_table_stop),
      .stream_valid     (table_line_valid),
      .stream_value     (table_line_decay),
      .sw_req           (regs_bottom_table_req.req),
      .sw_we            (regs_bottom_table_req.we),
      .sw_addr          (regs_bottom_table_req.addr),
      .sw_wdata         (regs_bottom_table_req.wdata),
      .sw_ack           (bottom_regs_table_rsp.ack),
      .sw_rdata         (bottom_regs_table_rsp.rdata)
  );

  // --------------------------------------------------------------------------
  // Bottom threshold and residual
  // --------------------------------------------------------------------------

  slr_bottom_thr u_thr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .line_thr_start        (gate_start),
      .mfilt_thr_noise       (mfilt_bottom_desc.noise[LANE_GREEN]),
      .regs_thr_factor       (settings_q.factor),
      .line_thr_valid        (line_thr_valid),
      .line_thr_gain         (line_thr_gain),
      .thr_resid_threshold_s4(thr_resid_threshold)
  );

  slr_bottom_resid u_resid (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .line_resid_valid      (line_resid_valid),
      .line_resid_first      (line_resid_first),
      .line_resid_last       (line_resid_last),
      .line_resid_beat       (line_resid_beat),
      .line_resid_sample     (line_resid_sample),
      .line_resid_amp        (line_resid_amp),
      .line_resid_decay      (line_resid_decay),
      .start_resid_found     (start_found),
      .start_resid_bin       (start_bin),
      .start_resid_region    (start_region),
      .thr_resid_threshold_s3(thr_resid_threshold),
      .resid_cand_valid_s4   (resid_cand_valid),
      .resid_cand_beat_s4    (resid_cand_beat)
  );

  // --------------------------------------------------------------------------
  // Candidates, list, selection
  // --------------------------------------------------------------------------

  slr_bottom_cand u_cand (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_cand_width_min(settings_q.width_min),
      .regs_cand_width_max(settings_q.width_max),
      .regs_cand_conf_min (settings_q.conf_min),
      .resid_cand_valid   (resid_cand_valid),
      .resid_cand_beat    (resid_cand_beat),
      .cand_select_merged (cand_select_merged),
      .cand_list_valid_s3 (cand_list_valid_next),
      .cand_list_amp_s3   (cand_list_amp_next),
      .cand_list_valid_s4 (cand_list_valid),
      .cand_list_entry_s4 (cand_list_entry),
      .cand_list_done_s4  (cand_list_done)
  );

  slr_bottom_list u_list (
      .clk               (clk),
      .rst_n             (rst_n),
      .line_list_clear   (gate_start),
      .cand_list_valid_s3(cand_list_valid_next),
      .cand_list_amp_s3  (cand_list_amp_next),
      .cand_list_valid   (cand_list_valid),
      .cand_list_entry   (cand_list_entry),
      .cand_list_done    (cand_list_done),
      .list_select_valid (list_select_valid),
      .list_select_entry (list_select_entry),
      .list_select_done  (list_select_done)
  );

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      surf_pos[lane]  = surf_bottom_result.lane[lane].pos;
      surf_edge[lane] = surf_bottom_result.lane[lane].edge_hit;
    end
  end

  slr_bottom_select u_select (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_select_shallow_limit(settings_q.shallow_limit),
      .regs_select_offset       (settings_q.offset),
      .start_select_lane        (start_lane),
      .surf_select_valid        (surf_bottom_valid),
      .surf_select_pos          (surf_pos),
      .surf_select_edge         (surf_edge),
      .surf_select_nir          (surf_bottom_result.use_nir),
      .cand_select_merged       (cand_select_merged),
      .list_select_valid        (list_select_valid),
      .list_select_entry        (list_select_entry),
      .list_select_done         (list_select_done),
      .select_regs_valid        (bottom_regs_valid),
      .select_regs_result       (bottom_regs_result)
  );

endmodule
