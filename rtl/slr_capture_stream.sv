// ============================================================================
// slr_capture_stream.sv : baseline, noise and realigned gate stream
// ============================================================================

module slr_capture_stream
  import slr_pkg::*;
  import slr_capture_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  cycle_t                                                     now,
    input  logic        [CHANNELS-1:0][BEAT_SAMPLES-1:0][SAMPLE_W-1:0] adc_data,
    input  logic        [CHANNELS-1:0]                                 adc_valid,
    // The decided bit of the entry is implied by its placed bit
    /* verilator lint_off UNUSEDSIGNAL */
    input  shot_entry_t                                                queue_stream_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                       stream_queue_retire,
    output logic                                                       stream_busy,
    output logic                                                       capture_regs_commit_step2,
    output logic                                                       capture_accum_valid,
    output cap_beat_t                                                  capture_accum_beat,
    output shot_desc_t                                                 capture_accum_desc,
    output logic                                                       capture_regs_gate_end,
    output shot_info_t                                                 capture_regs_shot,
    output logic                                                       stream_event_invalid
);

  localparam int unsigned PAIR_W = SAMPLE_W + 1;
  localparam int unsigned BASE_SUM_W = SAMPLE_W + $clog2(BASELINE_SAMPLES);
  localparam int unsigned STEP_SUM_W = SAMPLE_W + $clog2(BASELINE_SAMPLES);
  localparam int unsigned BASE_SHIFT = $clog2(BASELINE_SAMPLES);
  localparam int unsigned STEP_SHIFT = STEP_SUM_W - NOISE_W;

  localparam logic [BASE_SUM_W-1:0] BASE_ROUND = BASE_SUM_W'(BASELINE_SAMPLES / 2);
  localparam logic [REL_W-1:0] REL_GATE = REL_W'(BASELINE_CYCLES);
  localparam logic [REL_W-1:0] REL_GATE_LAST = REL_W'(BASELINE_CYCLES + GATE_BEATS - 1);

  if (GATE_END_LATENCY != 2) begin : g_bad_gate_end
    $error("slr_capture_stream: the end-of-gate pulse is built for GATE_END_LATENCY = 2");
  end

  typedef logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][SAMPLE_W-1:0] bus_samples_t;

  // Per bus cycle of the window, carried beside the samples
  typedef struct packed {
    logic                    active;
    logic                    head;
    logic                    tail;
    logic [BEAT_SAMPLES-1:0] base_mask;
    logic [BEAT_SAMPLES-1:0] step_mask;
    logic                    beat;
    logic                    beat_first;
    logic                    beat_last;
  } bus_ctl_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } beat_ctl_t;

  // --------------------------------------------------------------------------
  // Window timing
  // --------------------------------------------------------------------------

  // The window runs from the first baseline bus cycle to the gate's last bus
  // cycle, counted by rel from 0. The gate opens at rel = BASELINE_CYCLES.
  logic                  window_q;
  logic [     REL_W-1:0] rel_q;
  logic [LANE_SEL_W-1:0] lane_q;
  logic [  CHANNELS-1:0] ch_enable_q;
  logic                  marked_q;

  logic                  window_start;
  logic                  window_end;
  logic                  window_active;
  logic [     REL_W-1:0] rel;
  logic [LANE_SEL_W-1:0] lane;
  logic [     REL_W-1:0] rel_last;

  assign window_start  = !window_q && queue_stream_entry.allocated && queue_stream_entry.placed
                       && (now == queue_stream_entry.place.base_cycle);
  assign window_active = window_start || window_q;
  assign rel = window_q ? rel_q : '0;
  assign lane = window_q ? lane_q : queue_stream_entry.place.lane;
  assign rel_last = REL_GATE_LAST + REL_W'(lane != '0);
  assign window_end = window_q && (rel_q == rel_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q    <= 1'b0;
      rel_q       <= '0;
      lane_q      <= '0;
      ch_enable_q <= '0;
      marked_q    <= 1'b0;
    end else if (window_start) begin
      window_q    <= 1'b1;
      rel_q       <= REL_W'(1);
      lane_q      <= queue_stream_entry.place.lane;
      ch_enable_q <= queue_stream_entry.trig.ch_enable;
      marked_q    <= queue_stream_entry.trig.marked;
    end else if (window_q) begin
      window_q <= !window_end;
      rel_q    <= rel_q + REL_W'(1);
    end
  end

  assign stream_queue_retire = window_end;

  // --------------------------------------------------------------------------
  // Lane masks
  // --------------------------------------------------------------------------

  // Baseline samples lie in bus cycles rel 0 (lanes from the gate lane up)
  // to rel 16 (lanes below it). A noise step pairs a sample with the one
  // before, so the first baseline sample starts no step.
  bus_ctl_t bus_ctl;

  always_comb begin
    bus_ctl.active     = window_active;
    bus_ctl.head       = window_start;
    bus_ctl.tail       = window_end;
    bus_ctl.beat       = window_active && (rel >= REL_GATE) && (rel <= REL_GATE_LAST);
    bus_ctl.beat_first = window_active && (rel == REL_GATE);
    bus_ctl.beat_last  = window_active && (rel == REL_GATE_LAST);
    for (int position = 0; position < BEAT_SAMPLES; position++) begin
      if (!window_active || rel > REL_GATE) begin
        bus_ctl.base_mask[position] = 1'b0;
        bus_ctl.step_mask[position] = 1'b0;
      end else if (rel == '0) begin
        bus_ctl.base_mask[position] = LANE_SEL_W'(position) >= lane;
        bus_ctl.step_mask[position] = LANE_SEL_W'(position) > lane;
      end else if (rel == REL_GATE) begin
        bus_ctl.base_mask[position] = LANE_SEL_W'(position) < lane;
        bus_ctl.step_mask[position] = LANE_SEL_W'(position) < lane;
      end else begin
        bus_ctl.base_mask[position] = 1'b1;
        bus_ctl.step_mask[position] = 1'b1;
      end
    end
  end

  logic gate_open;

  assign gate_open = bus_ctl.beat_first;

  // --------------------------------------------------------------------------
  // Bus registers
  // --------------------------------------------------------------------------

  bus_ctl_t                    ctl_b1_q;
  bus_samples_t                sample_b1_q;
  logic         [CHANNELS-1:0] valid_b1_q;
  bus_samples_t                sample_b2_q;
  logic         [CHANNELS-1:0] valid_b2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_b1_q <= '0;
    end else begin
      ctl_b1_q <= bus_ctl;
    end
  end

  always_ff @(posedge clk) begin
    if (window_active) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        sample_b1_q[channel] <= adc_valid[channel] ? adc_data[channel] : '0;
      end
      valid_b1_q <= adc_valid;
    end
    if (ctl_b1_q.active) begin
      sample_b2_q <= sample_b1_q;
      valid_b2_q  <= valid_b1_q;
    end
  end

  // --------------------------------------------------------------------------
  // Baseline and noise terms
  // --------------------------------------------------------------------------

  logic [CHANNELS-1:0][             1:0][  PAIR_W-1:0] base_pair;
  logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][SAMPLE_W-1:0] step_previous;
  logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][  SAMPLE_W:0] step_rise;
  logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][SAMPLE_W-1:0] step_fall;
  logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][SAMPLE_W-1:0] step_size;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int half = 0; half < 2; half++) begin
        base_pair[channel][half] =
            (ctl_b1_q.base_mask[2*half] ? PAIR_W'(sample_b1_q[channel][2*half]) : '0)
            + (ctl_b1_q.base_mask[2*half+1] ? PAIR_W'(sample_b1_q[channel][2*half+1]) : '0);
      end
      step_previous[channel] = {
        sample_b1_q[channel][BEAT_SAMPLES-2:0], sample_b2_q[channel][BEAT_SAMPLES-1]
      };
    end
  end

  // Both differences are formed at once and the positive one is kept
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int position = 0; position < BEAT_SAMPLES; position++) begin
        step_rise[channel][position] = {1'b0, sample_b1_q[channel][position]}
                                     - {1'b0, step_previous[channel][position]};
        step_fall[channel][position] = step_previous[channel][position]
                                     - sample_b1_q[channel][position];
        if (!ctl_b1_q.step_mask[position]) begin
          step_size[channel][position] = '0;
        end else if (step_rise[channel][position][SAMPLE_W]) begin
          step_size[channel][position] = step_fall[channel][position];
        end else begin
          step_size[channel][position] = step_rise[channel][position][SAMPLE_W-1:0];
        end
      end
    end
  end

  logic                                                ctl_s2_active_q;
  logic                                                ctl_s2_head_q;
  logic [CHANNELS-1:0][             1:0][  PAIR_W-1:0] base_pair_s2_q;
  logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][SAMPLE_W-1:0] step_size_s2_q;
  logic                                                ctl_s3_active_q;
  logic                                                ctl_s3_head_q;
  logic [CHANNELS-1:0][             1:0][  PAIR_W-1:0] step_pair_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s2_active_q <= 1'b0;
      ctl_s2_head_q   <= 1'b0;
      ctl_s3_active_q <= 1'b0;
      ctl_s3_head_q   <= 1'b0;
    end else begin
      ctl_s2_active_q <= ctl_b1_q.active;
      ctl_s2_head_q   <= ctl_b1_q.head;
      ctl_s3_active_q <= ctl_s2_active_q;
      ctl_s3_head_q   <= ctl_s2_head_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_b1_q.active) begin
      base_pair_s2_q <= base_pair;
      step_size_s2_q <= step_size;
    end
    if (ctl_s2_active_q) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        for (int half = 0; half < 2; half++) begin
          step_pair_s3_q[channel][half] <= PAIR_W'(step_size_s2_q[channel][2*half])
                                         + PAIR_W'(step_size_s2_q[channel][2*half+1]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Baseline and noise sums
  // --------------------------------------------------------------------------

  // The baseline sum starts at 32, so its top bits are the rounded mean
  logic [CHANNELS-1:0][BASE_SUM_W-1:0] base_sum_q;
  logic [CHANNELS-1:0][STEP_SUM_W-1:0] step_sum_q;

  always_ff @(posedge clk) begin
    if (ctl_s2_active_q) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        base_sum_q[channel] <= (ctl_s2_head_q ? BASE_ROUND : base_sum_q[channel])
                             + BASE_SUM_W'(base_pair_s2_q[channel][0])
                             + BASE_SUM_W'(base_pair_s2_q[channel][1]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_sum_q <= '0;
    end else if (ctl_s3_active_q) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        step_sum_q[channel] <= (ctl_s3_head_q ? '0 : step_sum_q[channel])
                             + STEP_SUM_W'(step_pair_s3_q[channel][0])
                             + STEP_SUM_W'(step_pair_s3_q[channel][1]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Invalid samples and end of gate
  // --------------------------------------------------------------------------

  logic invalid_q;
  logic gate_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalid_q  <= 1'b0;
      gate_end_q <= 1'b0;
    end else begin
      if (ctl_b1_q.active) begin
        invalid_q <= (invalid_q && !ctl_b1_q.head) || |(ch_enable_q & ~valid_b1_q);
      end
      gate_end_q <= ctl_b1_q.tail;
    end
  end

  // --------------------------------------------------------------------------
  // Realignment
  // --------------------------------------------------------------------------

  // Gate beat j is built when the bus registers hold bus cycles first + j
  // (b2) and first + j + 1 (b1): lanes from the gate lane up come from b2.
  beat_ctl_t                                     beat_d2_q;
  bus_samples_t                                  aligned_sample;
  logic         [CHANNELS-1:0][BEAT_SAMPLES-1:0] aligned_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_d2_q <= '0;
    end else begin
      beat_d2_q <= '{valid: ctl_b1_q.beat, first: ctl_b1_q.beat_first, last: ctl_b1_q.beat_last};
    end
  end

  logic [BEAT_SAMPLES-1:0][LANE_SEL_W:0] aligned_source;

  always_comb begin
    for (int position = 0; position < BEAT_SAMPLES; position++) begin
      aligned_source[position] = (LANE_SEL_W + 1)'(position) + (LANE_SEL_W + 1)'(lane_q);
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (aligned_source[position][LANE_SEL_W]) begin
          aligned_sample[channel][position] =
              sample_b1_q[channel][aligned_source[position][LANE_SEL_W-1:0]];
          aligned_valid[channel][position] = valid_b1_q[channel];
        end else begin
          aligned_sample[channel][position] =
              sample_b2_q[channel][aligned_source[position][LANE_SEL_W-1:0]];
          aligned_valid[channel][position] = valid_b2_q[channel];
        end
      end
    end
  end

  beat_ctl_t                                     beat_d3_q;
  bus_samples_t                                  sample_d3_q;
  logic         [CHANNELS-1:0][BEAT_SAMPLES-1:0] valid_d3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_d3_q <= '0;
    end else begin
      beat_d3_q <= beat_d2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_d2_q.valid) begin
      sample_d3_q <= aligned_sample;
      valid_d3_q  <= aligned_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Baseline subtraction
  // --------------------------------------------------------------------------

  cap_beat_t beat_out;

  always_comb begin
    beat_out.first = beat_d3_q.first;
    beat_out.last  = beat_d3_q.last;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int position = 0; position < BEAT_SAMPLES; position++) begin
        if (valid_d3_q[channel][position]) begin
          beat_out.sample[channel][position] =
              {1'b0, sample_d3_q[channel][position]}
              - {1'b0, base_sum_q[channel][BASE_SUM_W-1:BASE_SHIFT]};
        end else begin
          beat_out.sample[channel][position] = '0;
        end
        beat_out.clip[channel][position] = valid_d3_q[channel][position]
                                         && (sample_d3_q[channel][position] == FULL_SCALE);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_accum_valid <= 1'b0;
      capture_accum_beat  <= '0;
    end else begin
      capture_accum_valid <= beat_d3_q.valid;
      if (beat_d3_q.valid) begin
        capture_accum_beat <= beat_out;
      end else begin
        capture_accum_beat.first <= 1'b0;
        capture_accum_beat.last  <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shot information
  // --------------------------------------------------------------------------

  shot_info_t info_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q <= '0;
    end else if (gate_open) begin
      info_q.seq            <= queue_stream_entry.trig.seq;
      info_q.tod            <= queue_stream_entry.trig.tod;
      info_q.k              <= queue_stream_entry.trig.k;
      info_q.shots          <= queue_stream_entry.trig.shots;
      info_q.gen            <= queue_stream_entry.trig.gen;
      info_q.t0_frac        <= queue_stream_entry.t0_frac;
      info_q.delay          <= queue_stream_entry.place.delay;
      info_q.bound_delay    <= queue_stream_entry.place.bound_delay;
      info_q.t0_missing     <= queue_stream_entry.t0.missing;
      info_q.deferred       <= queue_stream_entry.place.deferred;
      info_q.trig_skew      <= queue_stream_entry.trig.trig_skew;
      info_q.sample_invalid <= 1'b0;
    end
  end

  always_comb begin
    capture_regs_shot                = info_q;
    capture_regs_shot.sample_invalid = invalid_q;
    capture_accum_desc.info          = capture_regs_shot;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      capture_accum_desc.noise[channel] = step_sum_q[channel][STEP_SUM_W-1:STEP_SHIFT];
    end
  end

  assign capture_regs_gate_end = gate_end_q;
  assign stream_event_invalid  = gate_end_q && invalid_q;

  // --------------------------------------------------------------------------
  // Commit step 2 and activity
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_regs_commit_step2 <= 1'b0;
    end else begin
      capture_regs_commit_step2 <= gate_open && marked_q;
    end
  end

  assign stream_busy = window_q || ctl_b1_q.active || ctl_s2_active_q || ctl_s3_active_q
                     || beat_d2_q.valid || beat_d3_q.valid || capture_accum_valid || gate_end_q;

endmodule
