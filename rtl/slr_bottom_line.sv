// ============================================================================
// slr_bottom_line.sv : delay line, amplitudes and the phase-moved decay
// ============================================================================

module slr_bottom_line
  import slr_pkg::*;
  import slr_bottom_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        mfilt_line_valid,
    input  logic                                        mfilt_line_first,
    input  logic                                        mfilt_line_last,
    input  logic        [BEAT_SAMPLES-1:0][ FILT_W-1:0] mfilt_line_sample,
    input  logic        [BEAT_SAMPLES-1:0][ GAIN_W-1:0] mfilt_line_gain,
    input  logic        [BEAT_SAMPLES-1:0][ FILT_W-1:0] mfilt_line_nir,
    input  decay_mode_t                                 regs_line_mode,
    input  logic                                        start_line_found,
    input  logic        [  GATE_BIN_W-1:0]              start_line_bin,
    input  logic        [    REGION_W-1:0]              start_line_region,
    input  phase_t                                      start_line_phase,
    input  logic        [BEAT_SAMPLES-1:0][TABLE_W-1:0] table_line_decay,
    output logic                                        line_start_event_valid,
    output logic        [ GATE_BEAT_W-1:0]              line_start_event_beat,
    output logic        [GATE_CYCLE_W-1:0]              line_start_cycle,
    output fit_sample_t                                 line_start_sample,
    output logic                                        line_table_start,
    output logic                                        line_table_stop,
    output logic                                        line_thr_valid,
    output logic        [BEAT_SAMPLES-1:0][ GAIN_W-1:0] line_thr_gain,
    output logic        [BEAT_SAMPLES-1:0][  AMP_W-1:0] line_resid_amp,
    output logic        [BEAT_SAMPLES-1:0][TABLE_W-1:0] line_resid_decay,
    output logic                                        line_resid_valid,
    output logic                                        line_resid_first,
    output logic                                        line_resid_last,
    output logic        [ GATE_BEAT_W-1:0]              line_resid_beat,
    output logic        [BEAT_SAMPLES-1:0][ FILT_W-1:0] line_resid_sample
);

  localparam logic [GATE_CYCLE_W-1:0] GATE_CYCLE_MAX = '1;
  localparam logic [GATE_BIN_W-1:0] BIN_LAST = GATE_BIN_W'(GATE_SAMPLES - 1);

  if (STREAM_AGE < 2 || STREAM_AGE >= LINE_BEATS) begin : g_bad_stream_age
    $error("slr_bottom_line: the start bin's neighbours are not in the line");
  end

  if (RISE_AGES > LINE_BEATS || FIT_AGES > RISE_AGES) begin : g_bad_fit_ages
    $error("slr_bottom_line: the start fit reads beats that are not in the line");
  end

  // Decay of one bin with the partial products of |p| and its step to the
  // neighbour that the phase moves it toward
  typedef struct packed {
    logic [TABLE_W-1:0]                         decay;
    logic                                       move;
    logic                                       after_blank;
    logic [FRAC_W-1:0][DECAY_DIFF_W-1:0]        part;
  } decay_bin_t;

  logic        [  LINE_BEATS-1:0]                               valid_q;
  line_beat_t  [  LINE_BEATS-1:0]                               beat_q;
  line_beat_t                                                   beat_in;
  logic        [GATE_CYCLE_W-1:0]                               gate_cycle_q;
  logic        [ GATE_BEAT_W-1:0]                               stream_beat;
  logic        [      SLOT_W-1:0]                               start_slot;
  logic signed [      FILT_W-1:0]                               start_sample;
  logic signed [      FILT_W-1:0]                               previous_sample;
  logic signed [      FILT_W-1:0]                               next_sample;
  logic signed [      FILT_W-1:0]                               start_sample_q;
  logic signed [  AMP_DIFF_W-1:0]                               amp_step_previous_q;
  logic signed [  AMP_DIFF_W-1:0]                               amp_step_next_q;
  logic                                                         amp_lead;
  logic        [ GATE_BEAT_W-1:0]                               move_beat;
  logic                                                         amp_move_take;
  logic                                                         amp_select_take;
  logic signed [  AMP_DIFF_W-1:0]                               amp_step;
  logic signed [      FRAC_W-1:0][AMP_DIFF_W-1:0]               amp_part_q;
  logic signed [  AMP_PART_W-1:0]                               amp_move_high_next;
  logic signed [  AMP_PART_W-1:0]                               amp_move_low_next;
  logic signed [  AMP_PART_W-1:0]                               amp_move_high_q;
  logic signed [  AMP_PART_W-1:0]                               amp_move_low_q;
  logic signed [   AMP_SUM_W-1:0]                               lead_whole;
  logic signed [  AMP_DIFF_W-1:0]                               lead_sum;
  logic        [       AMP_W-1:0]                               lead_amp;
  logic        [    FIT_AGES-1:0][BEAT_SAMPLES-1:0][FILT_W-1:0] nir_q;
  logic        [    REGION_W-1:0]                               ref_bin_q;
  logic        [ GATE_BEAT_W-1:0]                               ref_tap_beat;
  logic signed [      FILT_W-1:0]                               ref_sample;
  logic                                                         ref_take;
  logic        [       AMP_W-1:0]                               ref_amp_q;

  logic        [BEAT_SAMPLES-1:0][     TABLE_W-1:0]             held_q;
  logic        [     TABLE_W-1:0]                               held_last_q;
  logic        [ GATE_BEAT_W-1:0]                               decay_beat;
  decay_bin_t  [BEAT_SAMPLES-1:0]                               decay_next;
  decay_bin_t  [BEAT_SAMPLES-1:0]                               decay_s1;
  logic        [BEAT_SAMPLES-1:0][DECAY_MOVE_W-1:0]             move_next;
  logic        [BEAT_SAMPLES-1:0][DECAY_MOVE_W-1:0]             move_s2;
  logic        [BEAT_SAMPLES-1:0][     TABLE_W-1:0]             decay_s2;
  logic        [BEAT_SAMPLES-1:0]                               after_blank_s2;

  // One copy of the amplitude per bin, so a bit of it drives the multipliers
  // of one bin only. dont_touch keeps the copies apart.
  (* dont_touch = "true" *)
  logic        [BEAT_SAMPLES-1:0][       AMP_W-1:0]             resid_amp_q;
  logic        [BEAT_SAMPLES-1:0][     TABLE_W-1:0]             resid_decay_q;

  // --------------------------------------------------------------------------
  // Line
  // --------------------------------------------------------------------------

  always_comb begin
    beat_in.first  = mfilt_line_first;
    beat_in.last   = mfilt_line_last;
    beat_in.sample = mfilt_line_sample;
    beat_in.gain   = mfilt_line_gain;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LINE_BEATS-2:0], mfilt_line_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (mfilt_line_valid) begin
      beat_q[0] <= beat_in;
    end
    for (int age = 2; age <= LINE_BEATS; age++) begin
      if (valid_q[age-2]) begin
        beat_q[age-1] <= beat_q[age-2];
      end
    end
  end

  // NIR samples, only as far as the start fit reads
  always_ff @(posedge clk) begin
    if (mfilt_line_valid) begin
      nir_q[0] <= mfilt_line_nir;
    end
    for (int age = 2; age <= FIT_AGES; age++) begin
      if (valid_q[age-2]) begin
        nir_q[age-1] <= nir_q[age-2];
      end
    end
  end

  // Cycles since the gate's first beat, so the beat of age a is beat
  // gate_cycle_q - a
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_cycle_q <= '0;
    end else if (mfilt_line_valid && mfilt_line_first) begin
      gate_cycle_q <= GATE_CYCLE_W'(1);
    end else if (gate_cycle_q != GATE_CYCLE_MAX) begin
      gate_cycle_q <= gate_cycle_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Taps
  // --------------------------------------------------------------------------

  assign line_start_event_valid = valid_q[EVENT_AGE-1];
  assign line_start_event_beat = GATE_BEAT_W'(gate_cycle_q - GATE_CYCLE_W'(EVENT_AGE));
  assign line_start_cycle = gate_cycle_q;

  always_comb begin
    line_start_sample.green[0] = mfilt_line_sample;
    for (int age = 1; age <= RISE_AGES; age++) begin
      line_start_sample.green[age] = beat_q[age-1].sample;
    end
    line_start_sample.nir[0] = mfilt_line_nir;
    for (int age = 1; age <= FIT_AGES; age++) begin
      line_start_sample.nir[age] = nir_q[age-1];
    end
  end

  assign line_thr_valid = valid_q[THRESHOLD_AGE-1];
  assign line_thr_gain = beat_q[THRESHOLD_AGE-1].gain;

  assign line_resid_valid = valid_q[LINE_BEATS-1];
  assign line_resid_first = beat_q[LINE_BEATS-1].first;
  assign line_resid_last = beat_q[LINE_BEATS-1].last;
  assign line_resid_beat = GATE_BEAT_W'(gate_cycle_q - GATE_CYCLE_W'(LINE_BEATS));
  assign line_resid_sample = beat_q[LINE_BEATS-1].sample;

  // --------------------------------------------------------------------------
  // Start and reference amplitudes, decay stream
  // --------------------------------------------------------------------------

  // The stream starts when the start beat passes the stream tap, so the
  // first decay values meet it at DECAY_AGE.
  assign stream_beat = GATE_BEAT_W'(gate_cycle_q - GATE_CYCLE_W'(STREAM_AGE));
  assign start_slot = start_line_bin[SLOT_W-1:0];
  assign start_sample = signed'(beat_q[STREAM_AGE-1].sample[start_slot]);

  assign line_table_start = valid_q[STREAM_AGE-1] && start_line_found
                            && stream_beat == start_line_bin[GATE_BIN_W-1:SLOT_W];
  assign line_table_stop = line_resid_valid && line_resid_last;

  // Last blanked bin, registered so that its decrement stays off the tap
  // and neighbour paths
  always_ff @(posedge clk) begin
    if (start_line_found) begin
      ref_bin_q <= start_line_region - 1'b1;
    end
  end

  // The reference bin s + BOT_BLANK passes the tap after the start beat. A
  // bin beyond the gate never does, and its amplitude stays 0.
  assign ref_tap_beat = GATE_BEAT_W'(gate_cycle_q - GATE_CYCLE_W'(REF_AGE));
  assign ref_sample = signed'(beat_q[REF_AGE-1].sample[ref_bin_q[SLOT_W-1:0]]);
  assign ref_take = regs_line_mode.ref_level && valid_q[REF_AGE-1] && start_line_found
                    && ref_bin_q < REGION_W'(GATE_SAMPLES)
                    && ref_tap_beat == ref_bin_q[GATE_BIN_W-1:SLOT_W];

  // Neighbours of the start bin, from the older beat before slot 0 and the
  // newer beat after the last slot. A bin outside the gate takes y(s).
  always_comb begin
    previous_sample = start_sample;
    next_sample = start_sample;
    if (start_slot == '0) begin
      if (start_line_bin != '0) begin
        previous_sample = signed'(beat_q[STREAM_AGE].sample[BEAT_SAMPLES-1]);
      end
    end else begin
      previous_sample = signed'(beat_q[STREAM_AGE-1].sample[start_slot-1'b1]);
    end
    if (start_slot == SLOT_W'(BEAT_SAMPLES - 1)) begin
      if (start_line_bin != BIN_LAST) begin
        next_sample = signed'(beat_q[STREAM_AGE-2].sample[0]);
      end
    end else begin
      next_sample = signed'(beat_q[STREAM_AGE-1].sample[start_slot+1'b1]);
    end
  end

  always_ff @(posedge clk) begin
    if (line_table_start) begin
      start_sample_q      <= start_sample;
      amp_step_previous_q <= AMP_DIFF_W'(previous_sample) - AMP_DIFF_W'(start_sample);
      amp_step_next_q     <= AMP_DIFF_W'(next_sample) - AMP_DIFF_W'(start_sample);
    end
  end

  always_ff @(posedge clk) begin
    if (line_table_start) begin
      ref_amp_q <= '0;
    end else if (ref_take) begin
      ref_amp_q <= (ref_sample < 0) ? '0 : AMP_W'(ref_sample);
    end
  end

  // --------------------------------------------------------------------------
  // Decay stage 1: neighbours and partial products
  // --------------------------------------------------------------------------

  // A positive phase moves toward the bin before, a negative one toward the
  // bin after. The start amplitude moves the other way, toward the surface.
  // Both products are registered as partial products here, so the phase
  // register's fan-out does not meet their sums.

  // The stream is held one beat, so the bin after a beat's last bin is on
  // the stream. The blanking's last bin takes itself as the bin after it.
  always_ff @(posedge clk) begin
    if (valid_q[DECAY_AGE-1]) begin
      held_q      <= table_line_decay;
      held_last_q <= held_q[BEAT_SAMPLES-1];
    end
  end

  assign decay_beat = GATE_BEAT_W'(gate_cycle_q - GATE_CYCLE_W'(DECAY_AGE + 1));

  always_comb begin
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      logic [REGION_W-1:0] bin;
      logic [ TABLE_W-1:0] previous;
      logic [ TABLE_W-1:0] next;
      logic                past_start;
      logic signed [DECAY_DIFF_W-1:0] step_previous;
      logic signed [DECAY_DIFF_W-1:0] step_next;
      logic signed [DECAY_DIFF_W-1:0] step;
      bin = REGION_W'({decay_beat, SLOT_W'(slot)});
      past_start = start_line_found && bin > REGION_W'(start_line_bin);
      previous = (slot == 0) ? held_last_q : held_q[(slot+BEAT_SAMPLES-1)%BEAT_SAMPLES];
      next = (slot == BEAT_SAMPLES - 1) ? table_line_decay[0] : held_q[(slot+1)%BEAT_SAMPLES];
      if (bin == ref_bin_q) begin
        next = held_q[slot];
      end
      decay_next[slot].decay = held_q[slot];
      decay_next[slot].move = regs_line_mode.phase && past_start && bin < start_line_region;
      decay_next[slot].after_blank = bin >= start_line_region;
      step_previous = signed'(DECAY_DIFF_W'(previous)) - signed'(DECAY_DIFF_W'(held_q[slot]));
      step_next = signed'(DECAY_DIFF_W'(next)) - signed'(DECAY_DIFF_W'(held_q[slot]));
      step = start_line_phase.negative ? step_next : step_previous;
      for (int bit_index = 0; bit_index < FRAC_W; bit_index++) begin
        decay_next[slot].part[bit_index] = start_line_phase.magnitude[bit_index] ? step : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[DECAY_AGE]) begin
      decay_s1 <= decay_next;
    end
  end

  // --------------------------------------------------------------------------
  // Decay stage 2: |p| times the step to the neighbour
  // --------------------------------------------------------------------------

  assign amp_lead = regs_line_mode.phase && regs_line_mode.lead != '0;
  assign move_beat = GATE_BEAT_W'(gate_cycle_q - GATE_CYCLE_W'(DECAY_AGE + 2));
  assign amp_move_take = valid_q[DECAY_AGE+1] && start_line_found
                         && move_beat == start_line_bin[GATE_BIN_W-1:SLOT_W];

  // The start amplitude's product is kept as two sums, the step times each
  // half of |p|, which stage 3 adds with A, because the whole product in one
  // stage left no setup slack.
  assign amp_select_take = valid_q[DECAY_AGE] && start_line_found
                           && decay_beat == start_line_bin[GATE_BIN_W-1:SLOT_W];
  assign amp_step = start_line_phase.negative ? amp_step_previous_q : amp_step_next_q;

  always_ff @(posedge clk) begin
    if (amp_select_take) begin
      for (int bit_index = 0; bit_index < FRAC_W; bit_index++) begin
        amp_part_q[bit_index] <= start_line_phase.magnitude[bit_index] ? amp_step : '0;
      end
    end
  end

  always_comb begin
    amp_move_high_next = '0;
    amp_move_low_next  = '0;
    if (amp_lead) begin
      for (int bit_index = 0; bit_index < PHASE_HALF_W; bit_index++) begin
        amp_move_high_next = amp_move_high_next
            + (AMP_PART_W'(signed'(amp_part_q[PHASE_HALF_W+bit_index])) <<< bit_index);
        amp_move_low_next = amp_move_low_next
            + (AMP_PART_W'(signed'(amp_part_q[bit_index])) <<< bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (amp_move_take) begin
      amp_move_high_q <= amp_move_high_next;
      amp_move_low_q  <= amp_move_low_next;
    end
  end

  always_comb begin
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      move_next[slot] = '0;
      if (decay_s1[slot].move) begin
        for (int bit_index = 0; bit_index < FRAC_W; bit_index++) begin
          move_next[slot] = move_next[slot]
              + (DECAY_MOVE_W'(signed'(decay_s1[slot].part[bit_index])) <<< bit_index);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[DECAY_AGE+1]) begin
      move_s2 <= move_next;
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        decay_s2[slot]       <= decay_s1[slot].decay;
        after_blank_s2[slot] <= decay_s1[slot].after_blank;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Decay stage 3: E = D + floor(|p| x step / 256), amplitude per bin
  // --------------------------------------------------------------------------

  // E lies between a bin's value and its neighbour's, so it fits the table
  // width, and so does A. Bins past the blanking take the reference level
  // when REF is set.
  assign lead_whole = (AMP_SUM_W'(start_sample_q) <<< FRAC_W)
                      + (AMP_SUM_W'(amp_move_high_q) <<< PHASE_HALF_W) + AMP_SUM_W'(amp_move_low_q);
  assign lead_sum = AMP_DIFF_W'(lead_whole >>> FRAC_W);
  assign lead_amp = (lead_sum < 0) ? '0 : AMP_W'(lead_sum);

  always_ff @(posedge clk) begin
    if (valid_q[DECAY_AGE+2]) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        resid_decay_q[slot] <= TABLE_W'(signed'(DECAY_MOVE_W'(decay_s2[slot]))
                                        + (signed'(move_s2[slot]) >>> FRAC_W));
        resid_amp_q[slot] <= (after_blank_s2[slot] && regs_line_mode.ref_level) ? ref_amp_q
                                                                                : lead_amp;
      end
    end
  end

  assign line_resid_amp   = resid_amp_q;
  assign line_resid_decay = resid_decay_q;

endmodule
