// ============================================================================
// slr_bottom_chk.sv : bound assertions for slr_bottom
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */

module slr_bottom_chk
  import slr_pkg::*;
  import slr_bottom_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              mfilt_bottom_valid,
    // Only the gate marks of the beat are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input filt_beat_t                        mfilt_bottom_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input surf_start_t    [   NUM_LANES-1:0] surf_bottom_start,
    input logic                              surf_bottom_valid,
    // Only the lane surfaces are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input surf_result_t                      surf_bottom_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              bottom_regs_valid,
    input bottom_result_t                    bottom_regs_result,
    input logic                              gate_busy_q,
    input logic                              start_found,
    input logic           [  LANE_IDX_W-1:0] start_lane,
    input logic           [  GATE_BIN_W-1:0] start_bin,
    input logic                              line_table_start,
    input logic                              table_line_valid,
    input logic                              start_phase_ready,
    input phase_t                            start_phase,
    input phase_t         [   NUM_LANES-1:0] lane_phase,
    input logic           [    OFFSET_W-1:0] green_offset,
    input logic           [    OFFSET_W-1:0] nir_offset,
    input logic           [      LEAD_W-1:0] lead,
    input logic                              line_amp_take,
    input logic                              line_amp_lead,
    input logic signed    [      FILT_W-1:0] line_start_sample,
    input logic           [       AMP_W-1:0] line_lead_amp,
    input logic                              line_phase_valid,
    input logic                              line_phase_mode,
    input logic                              line_ref_take,
    input logic                              line_resid_valid,
    input logic           [ GATE_BEAT_W-1:0] line_resid_beat,
    input logic                              resid_cand_valid,
    input logic           [LIST_ENTRIES-1:0] list_select_valid,
    input entry_t         [LIST_ENTRIES-1:0] list_select_entry,
    input logic                              cand_list_valid,
    input logic           [             1:0] close_count,
    input logic                              cand_emit,
    input logic signed    [     RESID_W-1:0] cand_peak_resid,
    input logic                              cand_open,
    input logic                              cand_flush,
    input logic                              cand_track_valid,
    input logic                              rise_found,
    input logic           [  RISE_GAP_W-1:0] rise_gap,
    input logic signed    [      FILT_W-1:0] rise_high,
    input logic signed    [      FILT_W-1:0] rise_low,
    input logic signed    [      FILT_W-1:0] rise_level,
    input logic                              green_fit_valid,
    input logic signed    [      FILT_W-1:0] green_peak,
    input logic                              green_div_valid,
    input logic           [      FRAC_W-1:0] green_div_quotient
);

  localparam int unsigned CYCLE_W = 16;
  localparam int unsigned WINDOW_SPAN = SURF_WINDOW_MAX - 1;
  localparam int unsigned FILT_HIGH = 2 ** (FILT_W - 1) - 1;

  logic                           in_gate_q;
  logic   [GATE_BEAT_W-1:0]       beat_count_q;
  logic   [GATE_BEAT_W-1:0]       beat_index;
  logic   [    CYCLE_W-1:0]       gate_cycle_q;
  logic   [  NUM_LANES-1:0]       seen_q;
  logic   [  NUM_LANES-1:0][11:0] seen_bin_q;
  logic   [  NUM_LANES-1:0][11:0] seen_decision_q;
  logic                           surf_done_q;
  int                             stream_tap_beat;
  int                             phase_tap_beat;
  int                             surface_phase;
  phase_t                         surface_phase_code;
  logic                           nir_wins;
  logic                           shift_ok;
  int                             start_low;
  int                             start_high;
  int                             nir_shift;
  int                             nir_start;
  int                             green_start;
  logic                           amp_check_q;
  logic                           rise_mode;
  logic                           rise_start;
  int                             rise_edge;
  int                             rise_bin;
  int                             rise_reference;
  int                             rise_whole;
  longint                         rise_fraction;
  logic   [     FRAC_W-1:0]       rise_fraction_q;
  int                             rise_phase;
  phase_t                         rise_phase_code;

  assign beat_index = mfilt_bottom_beat.first ? '0 : beat_count_q;

  // --------------------------------------------------------------------------
  // Gate tracking
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_gate_q    <= 1'b0;
      beat_count_q <= '0;
      gate_cycle_q <= '0;
      seen_q       <= '0;
      surf_done_q  <= 1'b0;
    end else begin
      if (mfilt_bottom_valid) begin
        in_gate_q    <= !mfilt_bottom_beat.last;
        beat_count_q <= beat_index + 1'b1;
      end
      if (mfilt_bottom_valid && mfilt_bottom_beat.first) begin
        gate_cycle_q <= CYCLE_W'(1);
        seen_q       <= '0;
        surf_done_q  <= 1'b0;
      end else begin
        if (gate_cycle_q != '1) begin
          gate_cycle_q <= gate_cycle_q + 1'b1;
        end
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (surf_bottom_start[lane].valid) begin
            seen_q[lane] <= 1'b1;
          end
        end
        if (surf_bottom_valid) begin
          surf_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (surf_bottom_start[lane].valid) begin
        seen_bin_q[lane]      <= surf_bottom_start[lane].bin;
        seen_decision_q[lane] <= surf_bottom_start[lane].decision_bin;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input beats
  // --------------------------------------------------------------------------

  a_first_outside_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      mfilt_bottom_valid && mfilt_bottom_beat.first |-> !in_gate_q)
  else $error("slr_bottom: first beat inside a gate");

  a_beat_inside_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      mfilt_bottom_valid && !mfilt_bottom_beat.first |-> in_gate_q)
  else $error("slr_bottom: beat outside a gate");

  a_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) in_gate_q |-> mfilt_bottom_valid)
  else $error("slr_bottom: gap inside a gate");

  a_gate_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      mfilt_bottom_valid |-> mfilt_bottom_beat.last == (beat_index == GATE_BEAT_W'(GATE_BEATS - 1)))
  else $error("slr_bottom: last beat at index %0d", beat_index);

  // The gate state is held until the result is out
  a_gate_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      mfilt_bottom_valid && mfilt_bottom_beat.first |-> !gate_busy_q)
  else $error("slr_bottom: gate starts before the last result is out");

  // --------------------------------------------------------------------------
  // Start pulses
  // --------------------------------------------------------------------------

  // The history behind $past is a few bits deep and up to the latency long
  /* verilator lint_off TICKCOUNT */
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    surf_start_t pulse;

    assign pulse = surf_bottom_start[lane];

    a_pulse_timing :
    assert property (@(posedge clk) disable iff (!rst_n) pulse.valid |-> $past(
        mfilt_bottom_valid, SURF_START_LATENCY
    ) && $past(
        beat_index, SURF_START_LATENCY
    ) == pulse.decision_bin[GATE_BIN_W-1:SLOT_W])
    else
      $error(
          "slr_bottom: lane %0d pulse for bin %0d not %0d cycles after its beat",
          lane,
          pulse.decision_bin,
          SURF_START_LATENCY
      );

    a_pulse_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        pulse.valid |-> pulse.bin <= pulse.decision_bin
        && int'(pulse.decision_bin) - int'(pulse.bin) <= WINDOW_SPAN
        && int'(pulse.decision_bin) < GATE_SAMPLES)
    else
      $error(
          "slr_bottom: lane %0d surface bin %0d outside the window to %0d",
          lane,
          pulse.bin,
          pulse.decision_bin
      );

    // The surface result of the gate names the same surface bin
    a_pulse_matches_surface :
    assert property (@(posedge clk) disable iff (!rst_n)
        surf_bottom_valid |-> surf_bottom_result.lane[lane].found == seen_q[lane]
        && (!seen_q[lane] || surf_bottom_result.lane[lane].bin == seen_bin_q[lane]))
    else $error("slr_bottom: lane %0d start pulse differs from its surface result", lane);

    a_pulse_once :
    assert property (@(posedge clk) disable iff (!rst_n) pulse.valid |-> !seen_q[lane])
    else $error("slr_bottom: lane %0d decided twice in a gate", lane);
  end

  // --------------------------------------------------------------------------
  // Start rule
  // --------------------------------------------------------------------------

  always_comb begin
    nir_wins = seen_q[LANE_NIR] && (!seen_q[LANE_GREEN]
               || int'(seen_decision_q[LANE_NIR]) <= int'(seen_decision_q[LANE_GREEN]) + 16);
    start_low = int'(seen_bin_q[LANE_NIR]) - int'(START_SHIFT_MAX);
    start_high = int'(seen_bin_q[LANE_NIR]) + int'(START_SHIFT_MAX);
    nir_shift = ((int'(signed'(nir_offset)) - int'(signed'(green_offset)) + 128) >>> 8) - int'(lead);
    if (nir_shift > int'(START_SHIFT_MAX)) nir_shift = int'(START_SHIFT_MAX);
    if (nir_shift < -int'(START_SHIFT_MAX)) nir_shift = -int'(START_SHIFT_MAX);
    nir_start = int'(seen_bin_q[LANE_NIR]) + nir_shift;
    if (nir_start < 0) nir_start = 0;
    if (nir_start > GATE_SAMPLES - 1) nir_start = GATE_SAMPLES - 1;
    green_start = int'(seen_bin_q[LANE_GREEN]) - int'(lead);
    if (green_start < 0) green_start = 0;
    // Rising-edge start, from the edge bin e = m - gap the start unit found
    rise_mode  = line_phase_mode && lead != '0;
    rise_start = rise_mode && rise_found;
    rise_edge  = int'(seen_bin_q[LANE_GREEN]) - int'(rise_gap);
    rise_fraction = 0;
    if (rise_high > rise_low) begin
      rise_fraction = (256 * (longint'(rise_high) - longint'(rise_level)))
                      / (longint'(rise_high) - longint'(rise_low));
    end
    if (rise_fraction > longint'(PHASE_LIMIT)) rise_fraction = longint'(PHASE_LIMIT);
    rise_reference = 256 * (rise_edge + int'(RISE_REACH)) + int'(RISE_FRACTION)
                     - int'(rise_fraction);
    rise_whole = (rise_reference >>> 8) - int'(lead);
    rise_bin   = (rise_whole > GATE_SAMPLES - 1) ? GATE_SAMPLES - 1 : rise_whole;
    rise_phase = 256 * (rise_edge + int'(RISE_REACH)) + int'(RISE_FRACTION) - int'(rise_fraction_q)
                 - 256 * (int'(start_bin) + int'(lead));
    if (rise_phase > int'(PHASE_LIMIT)) rise_phase = int'(PHASE_LIMIT);
    if (rise_phase < -int'(PHASE_LIMIT)) rise_phase = -int'(PHASE_LIMIT);
    rise_phase_code.negative = rise_phase < 0;
    rise_phase_code.magnitude = FRAC_W'((rise_phase < 0) ? -rise_phase : rise_phase);
    shift_ok = int'(start_bin) >= ((start_low < 0) ? 0 : start_low)
               && int'(start_bin) <= ((start_high > GATE_SAMPLES - 1) ? GATE_SAMPLES - 1 : start_high)
               && int'(start_bin) == nir_start;
    stream_tap_beat = int'(gate_cycle_q) - int'(STREAM_AGE);
    phase_tap_beat = int'(gate_cycle_q) - int'(DECAY_AGE + PHASE_READ_STAGE);
    surface_phase = int'(surf_bottom_result.lane[start_lane].pos)
                    - 256 * (int'(start_bin) + int'(lead)) - int'(signed'(green_offset));
    if (surface_phase > int'(PHASE_LIMIT)) surface_phase = int'(PHASE_LIMIT);
    if (surface_phase < -int'(PHASE_LIMIT)) surface_phase = -int'(PHASE_LIMIT);
    surface_phase_code.negative  = surface_phase < 0;
    surface_phase_code.magnitude = FRAC_W'((surface_phase < 0) ? -surface_phase : surface_phase);
  end

  // The start register is seen one cycle after the pulse that decides it
  a_start_nir :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      start_found
  ) && start_lane == LANE_IDX_W'(LANE_NIR) |-> nir_wins && shift_ok)
  else $error("slr_bottom: NIR start at bin %0d breaks the start rule", start_bin);

  a_start_green :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      start_found
  ) && start_lane == LANE_IDX_W'(LANE_GREEN) |-> seen_q[LANE_GREEN] && !nir_wins &&
      int'(start_bin) == (rise_start ? rise_bin : green_start))
  else $error("slr_bottom: green start at bin %0d breaks the start rule", start_bin);

  // The edge bin lies in the gate, and bin e - 1 is at or below h while
  // bin e is above it
  a_rise_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      start_found
  ) && start_lane == LANE_IDX_W'(LANE_GREEN) &&
      rise_start |-> rise_edge >= 1 && rise_low <= rise_level && rise_high > rise_level)
  else $error("slr_bottom: edge bin %0d does not cross the quarter level", rise_edge);

  // The surface search reports a surface above its threshold, which is
  // never negative, and the edge divides by a step that this keeps positive
  a_rise_surface_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      green_fit_valid && rise_mode |-> green_peak > 0)
  else $error("slr_bottom: green surface level %0d under the rising-edge start", green_peak);

  a_rise_fraction :
  assert property (@(posedge clk) disable iff (!rst_n)
      green_div_valid && rise_mode && rise_found |-> longint'(green_div_quotient) == rise_fraction)
  else
    $error(
        "slr_bottom: edge fraction %0d, the edge samples give %0d",
        green_div_quotient,
        rise_fraction
    );

  a_green_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_found && start_lane == LANE_IDX_W'(LANE_GREEN) && surf_bottom_start[LANE_NIR].valid |->
      int'(surf_bottom_start[LANE_NIR].decision_bin)
      > int'(seen_decision_q[LANE_GREEN]) + int'(NIR_WAIT_BINS))
  else $error("slr_bottom: green start taken before the NIR wait ended");

  a_start_before_surface :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(start_found) |-> !surf_done_q)
  else $error("slr_bottom: start decided after the surface result");

  // The start beat must not have passed the stream tap when the start is
  // known, or the decay stream and the start amplitude miss it
  a_start_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      start_found
  ) |-> stream_tap_beat <= int'(start_bin[GATE_BIN_W-1:SLOT_W]))
  else
    $error(
        "slr_bottom: start bin %0d known with beat %0d at the stream tap",
        start_bin,
        stream_tap_beat
    );

  a_stream_once :
  assert property (@(posedge clk) disable iff (!rst_n) line_table_start |-> start_found)
  else $error("slr_bottom: decay stream without a start");

  // Every searched beat met the stream, and so did the beat after it, whose
  // first value is the last bin's neighbour
  a_stream_covers_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_resid_valid && start_found
      && line_resid_beat >= start_bin[GATE_BIN_W-1:SLOT_W] |-> $past(
      table_line_valid, DECAY_STAGES + 1
  ) && $past(
      table_line_valid, DECAY_STAGES
  ))
  else $error("slr_bottom: searched beat %0d without decay values", line_resid_beat);

  // The start lane's phase is formed before the start beat reads it
  a_phase_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_phase_valid && line_phase_mode && start_found
      && phase_tap_beat == int'(start_bin[GATE_BIN_W-1:SLOT_W]) |-> start_phase_ready)
  else $error("slr_bottom: start beat %0d reads the phase before it is formed", phase_tap_beat);

  a_phase_of_start_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_found |-> start_phase === lane_phase[start_lane])
  else $error("slr_bottom: start phase differs from the phase of lane %0d", start_lane);

  // The start unit repeats the start lane's surface fit, so its phase is the
  // one the surface result gives, unless the start comes from the rising
  // edge. The unit testbench forms that position only for gates with the
  // phase mode on.
  a_phase_matches_surface :
  assert property (@(posedge clk) disable iff (!rst_n)
      surf_bottom_valid && line_phase_mode && start_found && start_phase_ready
      && !(start_lane == LANE_IDX_W'(LANE_GREEN) && rise_start) |->
      start_phase == surface_phase_code)
  else
    $error(
        "slr_bottom: start phase %0d of lane %0d, the surface result gives %0d",
        start_phase.negative ? -int'(start_phase.magnitude) : int'(start_phase.magnitude),
        start_lane,
        surface_phase
    );

  always_ff @(posedge clk) begin
    if (green_div_valid) begin
      rise_fraction_q <= green_div_quotient;
    end
  end

  a_rise_phase :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      start_phase_ready
  ) && start_lane == LANE_IDX_W'(LANE_GREEN) && rise_start |-> start_phase == rise_phase_code)
  else
    $error(
        "slr_bottom: edge start phase %0d, expected %0d",
        start_phase.negative ? -int'(start_phase.magnitude) : int'(start_phase.magnitude),
        rise_phase
    );

  a_phase_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_phase_ready && start_phase.magnitude == '0 |-> !start_phase.negative)
  else $error("slr_bottom: phase 0 marked negative");

  // Without the lead or the phase mode, A is the start bin's level
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_check_q <= 1'b0;
    end else begin
      amp_check_q <= line_amp_take;
    end
  end

  a_amp_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      amp_check_q && !line_amp_lead |->
      line_lead_amp == ((line_start_sample < 0) ? '0 : AMP_W'(line_start_sample)))
  else $error("slr_bottom: start amplitude %0d moved without the lead", line_lead_amp);

  a_ref_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) line_ref_take |-> start_found)
  else $error("slr_bottom: reference amplitude taken without a start");

  // --------------------------------------------------------------------------
  // Candidates and list
  // --------------------------------------------------------------------------

  a_one_close_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) resid_cand_valid |-> close_count <= 2'd1)
  else $error("slr_bottom: %0d candidates close in one beat", close_count);

  a_close_has_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) cand_emit |-> cand_open)
  else $error("slr_bottom: a candidate closes with none open");

  // The amplitude keeps the low FILT_W bits of the wider residual
  a_close_amp_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_emit |-> cand_peak_resid > 0 && cand_peak_resid <= signed'(RESID_W'(FILT_HIGH)))
  else $error("slr_bottom: candidate amplitude %0d outside the amplitude range", cand_peak_resid);

  // The candidate open at the gate end closes in a cycle without a beat
  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cand_flush |-> !cand_track_valid)
  else $error("slr_bottom: gate-end close meets a beat");

  for (genvar index = 0; index + 1 < LIST_ENTRIES; index++) begin : g_sorted
    a_list_sorted :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_select_valid[index+1] |-> list_select_valid[index]
        && list_select_entry[index].amp >= list_select_entry[index+1].amp)
    else $error("slr_bottom: list entries %0d and %0d out of order", index, index + 1);
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  a_result_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      mfilt_bottom_valid && mfilt_bottom_beat.last |-> ##BOTTOM_LATENCY bottom_regs_valid)
  else $error("slr_bottom: no result %0d cycles after the last beat", BOTTOM_LATENCY);

  a_result_source :
  assert property (@(posedge clk) disable iff (!rst_n) bottom_regs_valid |-> $past(
      mfilt_bottom_valid && mfilt_bottom_beat.last, BOTTOM_LATENCY
  ))
  else $error("slr_bottom: result without a gate");
  /* verilator lint_on TICKCOUNT */

  a_no_bottom_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      bottom_regs_valid && !bottom_regs_result.found |->
      {
        bottom_regs_result.edge_hit,
        bottom_regs_result.pos,
        bottom_regs_result.amp,
        bottom_regs_result.width,
        bottom_regs_result.conf,
        bottom_regs_result.water_path
      } == '0)
  else $error("slr_bottom: fields set without a bottom");

  a_no_surface_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      bottom_regs_valid && !start_found |-> bottom_regs_result == '0)
  else $error("slr_bottom: result set without a surface");

  a_edge_last_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      bottom_regs_valid && bottom_regs_result.edge_hit |-> bottom_regs_result.found)
  else $error("slr_bottom: edge without a bottom");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_nir_start :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      start_found
  ) && start_lane == LANE_IDX_W'(LANE_NIR));

  c_green_start :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      start_found
  ) && start_lane == LANE_IDX_W'(LANE_GREEN));

  c_green_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      start_found
  ) && start_lane == LANE_IDX_W'(LANE_GREEN) && !$past(
      surf_bottom_start[LANE_GREEN].valid
  ));

  c_list_full_insert :
  cover property (@(posedge clk) disable iff (!rst_n) cand_list_valid && (&list_select_valid));

  c_close_then_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      cand_emit && !cand_flush ##1 cand_emit && cand_flush);

  c_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      bottom_regs_valid && bottom_regs_result.found);

  c_shallow :
  cover property (@(posedge clk) disable iff (!rst_n)
      bottom_regs_valid && bottom_regs_result.shallow);

  c_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      bottom_regs_valid && bottom_regs_result.edge_hit);

  c_phase_negative :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_phase_valid && line_phase_mode && start_phase_ready && start_phase.negative);

  c_phase_positive :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_phase_valid && line_phase_mode && start_phase_ready && !start_phase.negative
      && start_phase.magnitude != '0);

  c_ref_take :
  cover property (@(posedge clk) disable iff (!rst_n) line_ref_take);

  c_lead_toward_next :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_amp_take && line_amp_lead && !start_phase.negative && start_phase.magnitude != '0);

  c_lead_toward_previous :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_amp_take && line_amp_lead && start_phase.negative);

  c_rise_start :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      start_found
  ) && start_lane == LANE_IDX_W'(LANE_GREEN) && rise_start);

  c_rise_held :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      start_found
  ) && start_lane == LANE_IDX_W'(LANE_GREEN) && rise_start &&
      rise_whole > GATE_SAMPLES - 1);

  // The edge search ends after the gate's last event has passed the start
  // unit
  c_rise_after_gate :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      start_found
  ) && start_lane == LANE_IDX_W'(LANE_GREEN) && rise_start && !$past(
      mfilt_bottom_valid, SURF_START_LATENCY + 1
  ));

  c_lead_green_start :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      start_found
  ) && start_lane == LANE_IDX_W'(LANE_GREEN) && lead == LEAD_W'(LEAD_MAX));

endmodule

bind slr_bottom slr_bottom_chk u_slr_bottom_chk (
    .*,
    .close_count(u_cand.close_count),
    .cand_emit(u_cand.emit),
    .cand_peak_resid(u_cand.closing_peak.resid),
    .cand_open(u_cand.cand_valid_q),
    .cand_flush(u_cand.flush_q),
    .cand_track_valid(u_cand.track_valid_s1),
    .line_phase_valid(u_line.valid_q[slr_bottom_pkg::DECAY_AGE+slr_bottom_pkg::PHASE_READ_STAGE-1]),
    .line_phase_mode(settings_q.mode.phase),
    .line_ref_take(u_line.ref_take),
    .lane_phase(u_start.phase_q),
    .green_offset(settings_q.lane_offset[slr_pkg::LANE_GREEN]),
    .nir_offset(settings_q.lane_offset[slr_pkg::LANE_NIR]),
    .lead(settings_q.mode.lead),
    .line_amp_take(u_line.amp_move_take),
    .line_amp_lead(u_line.amp_lead),
    .line_start_sample(u_line.start_sample_q),
    .line_lead_amp(u_line.lead_amp),
    .rise_found(u_start.rise_start_s3.found),
    .rise_gap(u_start.rise_pick_s2.gap),
    .rise_high(u_start.rise_pick_s2.high),
    .rise_low(u_start.rise_pick_s2.low),
    .rise_level(u_start.rise_pick_s2.level),
    .green_fit_valid(u_start.fit_valid_s1[slr_pkg::LANE_GREEN]),
    .green_peak(u_start.fit_samples_s1[slr_pkg::LANE_GREEN].peak),
    .green_div_valid(u_start.div_out_valid[slr_pkg::LANE_GREEN]),
    .green_div_quotient(u_start.div_out_quotient[slr_pkg::LANE_GREEN])
);

/* verilator lint_on SYNCASYNCNET */
