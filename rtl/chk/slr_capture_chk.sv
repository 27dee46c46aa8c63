// ============================================================================
// slr_capture_chk.sv : bound assertions for slr_capture
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */
// The checker takes whole structs of the unit and reads some fields only
/* verilator lint_off UNUSEDSIGNAL */

module slr_capture_chk
  import slr_pkg::*;
  import slr_capture_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input cycle_t                         now_q,
    input logic                           regs_capture_enable,
    input place_set_t                     regs_capture_place_staged,
    input logic                           capture_regs_commit_step1,
    input logic                           capture_regs_commit_step2,
    input logic                           capture_regs_idle,
    input logic                           capture_accum_valid,
    input cap_beat_t                      capture_accum_beat,
    input shot_desc_t                     capture_accum_desc,
    input logic                           capture_regs_gate_end,
    input shot_info_t                     capture_regs_shot,
    input cap_events_t                    capture_regs_events,
    input logic                           shot_seq_valid,
    input logic                           queue_trig_full,
    input logic                           trig_queue_accept,
    input logic                           trig_queue_alloc_s1,
    input shot_trig_t                     trig_queue_shot_s1,
    input t0_search_t                     trig_t0_search_s1,
    input logic         [     SLOT_W-1:0] queue_t0_slot,
    input logic                           t0_queue_first_decided,
    input t0_decision_t                   t0_queue_first,
    input t0_write_t                      t0_queue_decide,
    input frac_write_t                    t0_queue_frac,
    input place_write_t                   place_queue_write,
    input shot_entry_t                    queue_place_entry,
    input logic                           stream_queue_retire,
    input logic         [OCCUPANCY_W-1:0] queue_count
);

  localparam int unsigned DEPTH = SHOT_QUEUE_DEPTH;

  // Cycles from the first bus cycle of a gate to its first output beat
  localparam int unsigned CAPTURE_LATENCY = 4;

  // Cycles from a found T0 to its fraction: divider request, skid, divider
  localparam int unsigned FRAC_CYCLES = 2 + FRAC_W + 1;

  // --------------------------------------------------------------------------
  // Checker state
  // --------------------------------------------------------------------------

  logic                     first_beat;
  int unsigned              beat_index_q;
  logic                     in_gate_q;
  int unsigned              since_close_q;
  logic                     closed_once_q;
  int unsigned              gate_end_owed_q;
  int unsigned              step2_owed_q;
  shot_info_t               desc_info_q;
  logic        [SLOT_W-1:0] stream_slot_q;
  logic        [ DEPTH-1:0] allocated_q;
  logic        [ DEPTH-1:0] decided_q;
  logic        [ DEPTH-1:0] frac_owed_q;
  int unsigned              frac_age_q      [DEPTH];

  assign first_beat = capture_accum_valid && capture_accum_beat.first;

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    next_slot = (slot == SLOT_W'(DEPTH - 1)) ? '0 : slot + SLOT_W'(1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q    <= 0;
      in_gate_q       <= 1'b0;
      since_close_q   <= 0;
      closed_once_q   <= 1'b0;
      gate_end_owed_q <= 0;
      step2_owed_q    <= 0;
      desc_info_q     <= '0;
      stream_slot_q   <= '0;
    end else begin
      if (capture_accum_valid) begin
        in_gate_q    <= !capture_accum_beat.last;
        beat_index_q <= capture_accum_beat.last ? 0 : beat_index_q + 1;
      end
      if (stream_queue_retire) begin
        since_close_q <= 1;
        closed_once_q <= 1'b1;
        stream_slot_q <= next_slot(stream_slot_q);
      end else if (since_close_q < GATE_SPACING + CAPTURE_LATENCY + 1) begin
        since_close_q <= since_close_q + 1;
      end
      gate_end_owed_q <= gate_end_owed_q + int'(first_beat) - int'(capture_regs_gate_end);
      step2_owed_q <= step2_owed_q + int'(capture_regs_commit_step1)
                    - int'(capture_regs_commit_step2);
      if (first_beat) begin
        desc_info_q <= capture_accum_desc.info;
      end
    end
  end

  // Shadow of the slot states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      decided_q   <= '0;
      frac_owed_q <= '0;
      for (int slot = 0; slot < DEPTH; slot++) begin
        frac_age_q[slot] <= 0;
      end
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (frac_owed_q[slot]) begin
          frac_age_q[slot] <= frac_age_q[slot] + 1;
        end
      end
      if (stream_queue_retire) begin
        allocated_q[stream_slot_q] <= 1'b0;
        decided_q[stream_slot_q]   <= 1'b0;
      end
      if (t0_queue_decide.valid) begin
        decided_q[t0_queue_decide.slot] <= 1'b1;
        if (!t0_queue_decide.decision.missing) begin
          frac_owed_q[t0_queue_decide.slot] <= 1'b1;
          frac_age_q[t0_queue_decide.slot]  <= 0;
        end
      end
      if (trig_queue_alloc_s1) begin
        allocated_q[queue_t0_slot] <= 1'b1;
        decided_q[queue_t0_slot]   <= t0_queue_first_decided;
        if (t0_queue_first_decided && !t0_queue_first.missing) begin
          frac_owed_q[queue_t0_slot] <= 1'b1;
          frac_age_q[queue_t0_slot]  <= 0;
        end
      end
      if (t0_queue_frac.valid) begin
        frac_owed_q[t0_queue_frac.slot] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shot queue
  // --------------------------------------------------------------------------

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) <= DEPTH)
  else $error("slr_capture: %0d shots in a queue of %0d", queue_count, DEPTH);

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) trig_queue_accept |-> !queue_trig_full)
  else $error("slr_capture: trigger accepted into a full queue");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> int'(queue_count) == int'($past(
      queue_count
  )) + int'($past(
      trig_queue_accept
  )) - int'($past(
      stream_queue_retire
  )))
  else $error("slr_capture: queue count stepped wrongly");

  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      trig_queue_alloc_s1 |-> !allocated_q[queue_t0_slot])
  else $error("slr_capture: allocation into the occupied slot %0d", queue_t0_slot);

  a_retire_occupied :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_queue_retire |-> allocated_q[stream_slot_q] && queue_count != '0)
  else $error("slr_capture: retire of an empty slot");

  // --------------------------------------------------------------------------
  // T0 decisions and fractions
  // --------------------------------------------------------------------------

  a_decide_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      t0_queue_decide.valid |-> allocated_q[t0_queue_decide.slot]
                                && !decided_q[t0_queue_decide.slot])
  else $error("slr_capture: T0 decided twice or for a free slot");

  a_decide_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      t0_queue_decide.valid && trig_queue_alloc_s1 |-> t0_queue_decide.slot != queue_t0_slot)
  else $error("slr_capture: both searches decided into one slot");

  a_frac_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      t0_queue_frac.valid |-> frac_owed_q[t0_queue_frac.slot])
  else $error("slr_capture: fraction without a found T0");

  // The gate opens at least BASELINE_CYCLES + PLACE_LEAD cycles after the
  // decision, so a bounded fraction is always in the entry before it is read
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_frac
    a_frac_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) frac_age_q[slot] <= FRAC_CYCLES)
    else $error("slr_capture: fraction of slot %0d late", slot);
  end

  // --------------------------------------------------------------------------
  // Placement
  // --------------------------------------------------------------------------

  // A bound delay, fixed or tracked, stays within the limits of the shot's
  // own copy; the deferral may add to the placed delay only
  a_delay_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_queue_write.valid
      && queue_place_entry.trig.delay_min <= queue_place_entry.trig.delay_max
      |-> place_queue_write.place.bound_delay >= queue_place_entry.trig.delay_min
          && place_queue_write.place.bound_delay <= queue_place_entry.trig.delay_max)
  else
    $error(
        "slr_capture: bound delay %0d outside [%0d, %0d]",
        place_queue_write.place.bound_delay,
        queue_place_entry.trig.delay_min,
        queue_place_entry.trig.delay_max
    );

  a_placed_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_queue_write.valid |->
      place_queue_write.place.delay >= place_queue_write.place.bound_delay
      && (place_queue_write.place.deferred
          || place_queue_write.place.delay == place_queue_write.place.bound_delay))
  else $error("slr_capture: placed delay differs from the bound delay without deferral");

  a_place_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_queue_write.valid |-> queue_place_entry.allocated && queue_place_entry.decided
                                  && !queue_place_entry.placed)
  else $error("slr_capture: placement of an undecided or placed entry");

  // The window start is compared for equality, so the entry must be placed
  // before its first baseline cycle
  cycle_t place_lead;

  assign place_lead = place_queue_write.place.base_cycle - now_q - CYCLE_W'(1);

  a_placed_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_queue_write.valid |-> !place_lead[CYCLE_W-1])
  else $error("slr_capture: gate placed after its baseline window started");

  // --------------------------------------------------------------------------
  // Gates
  // --------------------------------------------------------------------------

  a_gate_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_beat && closed_once_q |-> since_close_q >= GATE_SPACING + CAPTURE_LATENCY)
  else
    $error(
        "slr_capture: gate opened %0d cycles after the previous one closed",
        since_close_q - CAPTURE_LATENCY
    );

  a_gate_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_beat |-> gate_end_owed_q == 0 && !in_gate_q)
  else $error("slr_capture: gate opened before the previous one ended");

  a_one_gate_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_regs_gate_end |-> gate_end_owed_q == 1)
  else $error("slr_capture: end of gate without one open gate");

  a_gate_end_latency :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, GATE_END_LATENCY
  ) |-> capture_regs_gate_end == $past(
      stream_queue_retire, GATE_END_LATENCY
  ))
  else
    $error(
        "slr_capture: end-of-gate pulse not %0d cycles after the last bus cycle", GATE_END_LATENCY
    );

  a_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_gate_q |-> capture_accum_valid && !capture_accum_beat.first)
  else $error("slr_capture: gate beats not on consecutive cycles");

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_accum_valid |-> capture_accum_beat.last == (beat_index_q == GATE_BEATS - 1)
                              && capture_accum_beat.first == (beat_index_q == 0))
  else $error("slr_capture: first or last beat out of place at beat %0d", beat_index_q);

  a_valid_between_gates :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_gate_q && capture_accum_valid |-> capture_accum_beat.first)
  else $error("slr_capture: beat outside a gate");

  // The shot at the end of the gate is the one described with its first
  // beat, and its invalid flag can only have risen since
  function automatic shot_info_t settled(input shot_info_t info);
    settled = info;
    settled.sample_invalid = 1'b0;
  endfunction

  a_desc_matches :
  assert property (@(posedge clk) disable iff (!rst_n) capture_regs_gate_end |-> settled(
      capture_regs_shot
  ) == settled(
      desc_info_q
  ) && (capture_regs_shot.sample_invalid || !desc_info_q.sample_invalid))
  else $error("slr_capture: end-of-gate shot differs from the descriptor");

  a_invalid_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_regs_events.sample_invalid
      == (capture_regs_gate_end && capture_regs_shot.sample_invalid))
  else $error("slr_capture: sample_invalid event apart from its end of gate");

  // --------------------------------------------------------------------------
  // Setting generations
  // --------------------------------------------------------------------------

  // Placement fields of a shot, from its trigger stage or from the staged copy
  typedef struct packed {
    logic [GEN_W-1:0]      gen;
    logic [CHANNELS-1:0]   ch_enable;
    logic [COUNT_W-1:0]    shots;
    logic [DELAY_W-1:0]    gate_delay;
    logic [DELAY_W-1:0]    delay_min;
    logic [DELAY_W-1:0]    delay_max;
    logic                  track_enable;
    logic [T0_WIN_W-1:0]   win_start;
    logic [WIN_LAST_W-1:0] win_last;
    logic [SAMPLE_W-1:0]   threshold;
    logic [DELAY_W-1:0]    nominal;
  } shot_fields_t;

  function automatic shot_fields_t fields_of_shot(input shot_trig_t shot,
                                                  input t0_search_t search);
    fields_of_shot.gen          = shot.gen;
    fields_of_shot.ch_enable    = shot.ch_enable;
    fields_of_shot.shots        = shot.shots;
    fields_of_shot.gate_delay   = shot.gate_delay;
    fields_of_shot.delay_min    = shot.delay_min;
    fields_of_shot.delay_max    = shot.delay_max;
    fields_of_shot.track_enable = shot.track_enable;
    fields_of_shot.win_start    = search.win_start;
    fields_of_shot.win_last     = search.win_last;
    fields_of_shot.threshold    = search.threshold;
    fields_of_shot.nominal      = search.nominal;
  endfunction

  // SHOTS 0 counts as 1 and values above the build's limit as the limit
  function automatic shot_fields_t fields_of_copy(input place_set_t copy);
    fields_of_copy.gen          = copy.gen;
    fields_of_copy.ch_enable    = copy.ch_enable;
    fields_of_copy.shots        = (copy.shots == '0) ? COUNT_W'(1)
                                : (copy.shots > COUNT_W'(MAX_SHOTS)) ? COUNT_W'(MAX_SHOTS)
                                : copy.shots;
    fields_of_copy.gate_delay   = copy.gate_delay;
    fields_of_copy.delay_min    = copy.delay_min;
    fields_of_copy.delay_max    = copy.delay_max;
    fields_of_copy.track_enable = copy.track_enable;
    fields_of_copy.win_start    = copy.t0_win_start;
    fields_of_copy.win_last     = WIN_LAST_W'(copy.t0_win_start)
                                + ((copy.t0_win_len == '0) ? '0
                                   : WIN_LAST_W'(copy.t0_win_len - T0_WIN_W'(1)));
    fields_of_copy.threshold    = copy.t0_threshold;
    fields_of_copy.nominal      = copy.t0_nominal;
  endfunction

  // An accepted shot takes every placement setting from one generation: two
  // cycles later, after the commit step 1 that the shot may have performed,
  // the staged copy holds the same fields, and the shot is marked for step 2
  // exactly when it performed step 1
  a_shot_one_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      trig_queue_alloc_s1 |-> ##2 fields_of_shot(
      $past(trig_queue_shot_s1, 2), $past(trig_t0_search_s1, 2)
  ) == fields_of_copy(
      regs_capture_place_staged
  ) && $past(trig_queue_shot_s1.marked, 2) == $past(capture_regs_commit_step1, 2))
  else $error("slr_capture: shot placement settings differ from one staged generation");

  // --------------------------------------------------------------------------
  // Commit, events and idle
  // --------------------------------------------------------------------------

  a_step2_per_step1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_regs_commit_step2 |-> step2_owed_q > 0)
  else $error("slr_capture: commit step 2 without step 1");

  a_step_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) step2_owed_q <= DEPTH)
  else $error("slr_capture: %0d commit steps 2 owed", step2_owed_q);

  a_idle_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_regs_idle |-> queue_count == '0 && step2_owed_q == 0 && gate_end_owed_q == 0
                            && !capture_accum_valid && !capture_regs_gate_end)
  else $error("slr_capture: idle with a shot in flight");

  a_accepted_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> capture_regs_events.trig_accepted == $past(
      trig_queue_accept
  ))
  else $error("slr_capture: accepted trigger event out of step");

  a_step1_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_regs_commit_step1 |-> capture_regs_events.trig_accepted)
  else $error("slr_capture: commit step 1 without an accepted trigger");

  a_event_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_regs_events.trig_accepted || capture_regs_events.trig_overrun |-> shot_seq_valid)
  else $error("slr_capture: trigger event without a sequence number");

  a_event_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(capture_regs_events.trig_accepted && capture_regs_events.trig_overrun))
  else $error("slr_capture: trigger both accepted and overrun");

  a_counted_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) trig_queue_accept |-> regs_capture_enable)
  else $error("slr_capture: trigger accepted while disabled");

endmodule

bind slr_capture slr_capture_chk u_slr_capture_chk (.*);

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */
