// ============================================================================
// slr_capture.sv : trigger, T0, gate placement, baseline and gate stream
// ============================================================================

module slr_capture
  import slr_pkg::*;
  import slr_capture_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sample bus, T0 and time
    input logic [    CHANNELS-1:0][BEAT_SAMPLES-1:0][SAMPLE_W-1:0] adc_data,
    input logic [    CHANNELS-1:0]                                 adc_valid,
    input logic [    CHANNELS-1:0]                                 adc_trigger,
    input logic [BEAT_SAMPLES-1:0][    SAMPLE_W-1:0]               t0_data,
    input logic                                                    t0_valid,
    input logic [       TOD_W-1:0]                                 tod_time,

    // Registers
    input  logic       regs_capture_enable,
    input  logic       regs_capture_commit_pending,
    input  place_set_t regs_capture_place_sw,
    input  place_set_t regs_capture_place_staged,
    output logic       capture_regs_commit_step1,
    output logic       capture_regs_commit_step2,
    output logic       capture_regs_idle,

    // Tracker
    input track_t range_capture_track,

    // Gate stream
    output logic       capture_accum_valid,
    output cap_beat_t  capture_accum_beat,
    output shot_desc_t capture_accum_desc,

    // End of gate and events
    output logic        capture_regs_gate_end,
    output shot_info_t  capture_regs_shot,
    output cap_events_t capture_regs_events,

    // Shot sequence numbers
    output logic             shot_seq_valid,
    output logic [SEQ_W-1:0] shot_seq_number
);

  // --------------------------------------------------------------------------
  // Cycle count
  // --------------------------------------------------------------------------

  cycle_t now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + CYCLE_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Trigger
  // --------------------------------------------------------------------------

  logic       queue_trig_full;
  logic       trig_queue_accept;
  logic       trig_queue_alloc_s1;
  shot_trig_t trig_queue_shot_s1;
  t0_search_t trig_t0_search_s1;
  logic       trig_event_accepted;
  logic       trig_event_overrun;
  logic       trig_event_skew;

  slr_capture_trig u_trig (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .now                        (now_q),
      .adc_trigger                (adc_trigger),
      .tod_time                   (tod_time),
      .regs_capture_enable        (regs_capture_enable),
      .regs_capture_commit_pending(regs_capture_commit_pending),
      .regs_capture_place_sw      (regs_capture_place_sw),
      .regs_capture_place_staged  (regs_capture_place_staged),
      .queue_trig_full            (queue_trig_full),
      .trig_queue_accept          (trig_queue_accept),
      .trig_queue_alloc_s1        (trig_queue_alloc_s1),
      .trig_queue_shot_s1         (trig_queue_shot_s1),
      .trig_t0_search_s1          (trig_t0_search_s1),
      .capture_regs_commit_step1  (capture_regs_commit_step1),
      .shot_seq_valid             (shot_seq_valid),
      .shot_seq_number            (shot_seq_number),
      .trig_event_accepted        (trig_event_accepted),
      .trig_event_overrun         (trig_event_overrun),
      .trig_event_skew            (trig_event_skew)
  );

  // --------------------------------------------------------------------------
  // T0 search
  // --------------------------------------------------------------------------

  logic         [SLOT_W-1:0] queue_t0_slot;
  logic                      t0_queue_first_decided;
  t0_decision_t              t0_queue_first;
  t0_write_t                 t0_queue_decide;
  frac_write_t               t0_queue_frac;
  logic                      t0_event_missing;

  slr_capture_t0 u_t0 (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .now                   (now_q),
      .t0_data               (t0_data),
      .t0_valid              (t0_valid),
      .trig_t0_open_s1       (trig_queue_alloc_s1),
      .trig_t0_search_s1     (trig_t0_search_s1),
      .queue_t0_slot         (queue_t0_slot),
      .t0_queue_first_decided(t0_queue_first_decided),
      .t0_queue_first        (t0_queue_first),
      .t0_queue_decide       (t0_queue_decide),
      .t0_queue_frac         (t0_queue_frac),
      .t0_event_missing      (t0_event_missing)
  );

  // --------------------------------------------------------------------------
  // Shot queue
  // --------------------------------------------------------------------------

  place_write_t                   place_queue_write;
  logic                           stream_queue_retire;
  logic         [     SLOT_W-1:0] queue_place_slot;
  shot_entry_t                    queue_place_entry;
  shot_entry_t                    queue_stream_entry;
  logic         [OCCUPANCY_W-1:0] queue_count;

  slr_capture_queue u_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trig_queue_accept     (trig_queue_accept),
      .queue_trig_full       (queue_trig_full),
      .trig_queue_alloc_s1   (trig_queue_alloc_s1),
      .trig_queue_shot_s1    (trig_queue_shot_s1),
      .t0_queue_first_decided(t0_queue_first_decided),
      .t0_queue_first        (t0_queue_first),
      .queue_t0_slot         (queue_t0_slot),
      .t0_queue_decide       (t0_queue_decide),
      .t0_queue_frac         (t0_queue_frac),
      .place_queue_write     (place_queue_write),
      .stream_queue_retire   (stream_queue_retire),
      .queue_place_slot      (queue_place_slot),
      .queue_place_entry     (queue_place_entry),
      .queue_stream_entry    (queue_stream_entry),
      .queue_count           (queue_count)
  );

  // --------------------------------------------------------------------------
  // Placement
  // --------------------------------------------------------------------------

  logic place_event_deferred;

  slr_capture_place u_place (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (now_q),
      .range_capture_track (range_capture_track),
      .queue_place_slot    (queue_place_slot),
      .queue_place_entry   (queue_place_entry),
      .place_queue_write   (place_queue_write),
      .place_event_deferred(place_event_deferred)
  );

  // --------------------------------------------------------------------------
  // Baseline and gate stream
  // --------------------------------------------------------------------------

  logic stream_busy;
  logic stream_event_invalid;

  slr_capture_stream u_stream (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .now                      (now_q),
      .adc_data                 (adc_data),
      .adc_valid                (adc_valid),
      .queue_stream_entry       (queue_stream_entry),
      .stream_queue_retire      (stream_queue_retire),
      .stream_busy              (stream_busy),
      .capture_regs_commit_step2(capture_regs_commit_step2),
      .capture_accum_valid      (capture_accum_valid),
      .capture_accum_beat       (capture_accum_beat),
      .capture_accum_desc       (capture_accum_desc),
      .capture_regs_gate_end    (capture_regs_gate_end),
      .capture_regs_shot        (capture_regs_shot),
      .stream_event_invalid     (stream_event_invalid)
  );

  // --------------------------------------------------------------------------
  // Status and events
  // --------------------------------------------------------------------------

  assign capture_regs_idle = (queue_count == '0) && !stream_busy;

  always_comb begin
    capture_regs_events.trig_accepted  = trig_event_accepted;
    capture_regs_events.trig_overrun   = trig_event_overrun;
    capture_regs_events.t0_missing     = t0_event_missing;
    capture_regs_events.deferred       = place_event_deferred;
    capture_regs_events.trig_skew      = trig_event_skew;
    capture_regs_events.sample_invalid = stream_event_invalid;
  end

endmodule
