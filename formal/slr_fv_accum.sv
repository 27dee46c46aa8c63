// ============================================================================
// slr_fv_accum.sv : accumulator sums stay inside the sum range
// ============================================================================

// The proof follows one bin, chosen freely and held: one channel, one sample
// position and one beat of the gate. A bin's sum depends on its own memory
// word only, so the result holds for every bin.
module slr_fv_accum
  import slr_pkg::*;
  import slr_accum_pkg::*;
#(
    localparam int unsigned CHANNEL_SEL_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1,
    localparam int unsigned LANE_SEL_W    = $clog2(BEAT_SAMPLES)
) (
    input logic clk,
    input logic rst_n,

    // Gate stream from the capture unit
    input logic       capture_accum_valid,
    input cap_beat_t  capture_accum_beat,
    input shot_desc_t capture_accum_desc,

    // Bin followed by the proof
    input logic [CHANNEL_SEL_W-1:0] track_channel,
    input logic [   LANE_SEL_W-1:0] track_position,
    input logic [  GATE_BEAT_W-1:0] track_beat
);

  // Largest sample magnitude after baseline subtraction
  localparam int SAMPLE_MAX = 2 ** SAMPLE_W - 1;

  typedef logic signed [RAW_SUM_W+3:0] wide_t;

  logic started;

  slr_fv_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // --------------------------------------------------------------------------
  // Accumulator
  // --------------------------------------------------------------------------

  logic        accum_gain_valid;
  acc_beat_t   accum_gain_beat;
  acc_desc_t   accum_gain_desc;
  logic        accum_regs_valid;
  acc_result_t accum_regs_result;

  slr_accum u_accum (.*);

  // --------------------------------------------------------------------------
  // Bin followed
  // --------------------------------------------------------------------------

  logic [CHANNEL_SEL_W-1:0] channel_q;
  logic [   LANE_SEL_W-1:0] position_q;
  logic [  GATE_BEAT_W-1:0] beat_q;

  always_ff @(posedge clk) begin
    channel_q  <= track_channel;
    position_q <= track_position;
    beat_q     <= track_beat;
  end

  always_comb begin
    if (started) begin
      assume (track_channel == channel_q && track_position == position_q && track_beat == beat_q);
    end
  end

  // --------------------------------------------------------------------------
  // Assumptions: the gate stream as the capture unit sends it
  // --------------------------------------------------------------------------

  // Gates of GATE_BEATS beats on consecutive cycles, first and last marked,
  // with GATE_GAP_MIN idle cycles or more between them (the capture unit
  // keeps GATE_SPACING)
  localparam int unsigned GAP_W = $clog2(GATE_GAP_MIN + 1);

  logic                 in_gate_q;
  logic [GATE_BEAT_W:0] beats_q;
  logic [    GAP_W-1:0] idle_q;
  logic                 gate_start;
  logic [GATE_BEAT_W:0] beat_index;

  assign gate_start = capture_accum_valid && capture_accum_beat.first;
  assign beat_index = capture_accum_beat.first ? '0 : beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_gate_q <= 1'b0;
      beats_q   <= '0;
      idle_q    <= GAP_W'(GATE_GAP_MIN);
    end else begin
      if (capture_accum_valid) begin
        in_gate_q <= !capture_accum_beat.last;
        beats_q   <= beat_index + 1'b1;
        idle_q    <= '0;
      end else if (idle_q != GAP_W'(GATE_GAP_MIN)) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (started && in_gate_q) begin
      assume (capture_accum_valid && !capture_accum_beat.first);
    end
    if (started && capture_accum_valid) begin
      assume (capture_accum_beat.first == !in_gate_q);
      assume (capture_accum_beat.last == (beat_index == (GATE_BEAT_W + 1)'(GATE_BEATS - 1)));
    end
    if (started && gate_start) begin
      assume (idle_q == GAP_W'(GATE_GAP_MIN));
    end
  end

  // Sequences: N in 1..MAX_SHOTS, k below N, and each shot either starts a
  // sequence or follows the previous shot of the same sequence
  logic                     prev_q;
  logic       [    K_W-1:0] prev_k_q;
  logic       [COUNT_W-1:0] prev_shots_q;
  shot_info_t               info;

  assign info = capture_accum_desc.info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q       <= 1'b0;
      prev_k_q     <= '0;
      prev_shots_q <= '0;
    end else if (gate_start) begin
      prev_q       <= 1'b1;
      prev_k_q     <= info.k;
      prev_shots_q <= info.shots;
    end
  end

  always_comb begin
    if (started && gate_start) begin
      assume (info.shots >= COUNT_W'(1) && info.shots <= COUNT_W'(MAX_SHOTS));
      assume (COUNT_W'(info.k) < info.shots);
      assume (info.k == '0 || (prev_q && info.k == prev_k_q + 1'b1 && info.shots == prev_shots_q));
    end
  end

  // Baseline-subtracted samples: a 12-bit sample less a 12-bit baseline
  always_comb begin
    if (started && capture_accum_valid) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        for (int position = 0; position < BEAT_SAMPLES; position++) begin
          assume ($signed(capture_accum_beat.sample[channel][position]) <= SAMPLE_MAX &&
                  $signed(capture_accum_beat.sample[channel][position]) >= -SAMPLE_MAX);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Memory word of the bin
  // --------------------------------------------------------------------------

  logic                          track_bank;
  logic        [BANK_ADDR_W-1:0] track_word;
  acc_word_t                     word_bank  [BANKS];
  acc_word_t                     rdata_bank [BANKS];
  logic signed [      SUM_W-1:0] memory_sum;
  logic signed [      SUM_W-1:0] rdata_sum;

  assign track_bank    = beat_q[0];
  assign track_word    = beat_q[GATE_BEAT_W-1:1];

  assign word_bank[0]  = acc_word_t'(u_accum.g_bank[0].u_ram.g_flops.memory_q[track_word]);
  assign word_bank[1]  = acc_word_t'(u_accum.g_bank[1].u_ram.g_flops.memory_q[track_word]);
  assign rdata_bank[0] = acc_word_t'(u_accum.g_bank[0].u_ram.g_flops.rdata_q);
  assign rdata_bank[1] = acc_word_t'(u_accum.g_bank[1].u_ram.g_flops.rdata_q);
  assign memory_sum    = word_bank[track_bank].total[channel_q][position_q];
  assign rdata_sum     = rdata_bank[track_bank].total[channel_q][position_q];

  // --------------------------------------------------------------------------
  // Reference: beats in flight and writer of the word
  // --------------------------------------------------------------------------

  // Beat index and validity of the input one to four cycles back
  logic [3:0]                  valid_d;
  logic [3:0][GATE_BEAT_W-1:0] index_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= '0;
    end else begin
      valid_d <= {valid_d[2:0], capture_accum_valid};
    end
  end

  always_ff @(posedge clk) begin
    index_d <= {index_d[2:0], GATE_BEAT_W'(beat_index)};
  end

  logic written_q;
  logic [K_W-1:0] written_k_q;
  logic rewritten_q;
  logic track_write;
  logic track_in_flight;
  logic track_passed;

  assign track_write = u_accum.write_s4 && u_accum.ctrl_s4.index == beat_q;
  assign track_in_flight = (valid_d[0] && index_d[0] == beat_q)
                         || (valid_d[1] && index_d[1] == beat_q)
                         || (valid_d[2] && index_d[2] == beat_q)
                         || (valid_d[3] && index_d[3] == beat_q);
  assign track_passed = prev_q && beats_q > {1'b0, beat_q} && !track_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q   <= 1'b0;
      written_k_q <= '0;
      rewritten_q <= 1'b0;
    end else begin
      if (track_write) begin
        written_q   <= 1'b1;
        written_k_q <= prev_k_q;
      end
      if (gate_start) begin
        rewritten_q <= 1'b0;
      end else if (track_write) begin
        rewritten_q <= 1'b1;
      end
    end
  end

  // Sum of n shots of samples at most SAMPLE_MAX in magnitude
  function automatic logic holds(input wide_t value, input logic [K_W-1:0] shots);
    wide_t limit;
    limit = wide_t'(SAMPLE_MAX) * wide_t'(shots);
    return value <= limit && value >= -limit;
  endfunction

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  shot_mode_t mode;
  logic       track_s3;
  wide_t      raw_sum;

  assign mode     = u_accum.shot_mode_q;
  assign track_s3 = u_accum.valid_s3 && u_accum.ctrl_s3.index == beat_q;
  assign raw_sum  = wide_t'($signed(u_accum.raw_sum_s3[channel_q][position_q]));

  localparam wide_t SUM_LIMIT_MAX = wide_t'(2 ** (SUM_W - 1) - 1);
  localparam wide_t SUM_LIMIT_MIN = -wide_t'(2 ** (SUM_W - 1));

  // Beats on consecutive cycles in a gate, none in the gap before one
  logic history_ok;

  always_comb begin
    history_ok = 1'b1;
    for (int back = 0; back < 4; back++) begin
      if (!prev_q) begin
        history_ok &= !valid_d[back];
      end else if (in_gate_q) begin
        history_ok &= valid_d[back] == (back < int'(beats_q));
        if (back < int'(beats_q)) begin
          history_ok &= int'(index_d[back]) == int'(beats_q) - 1 - back;
        end
      end else begin
        history_ok &= valid_d[back] == (back >= int'(idle_q));
        if (back >= int'(idle_q)) begin
          history_ok &= int'(index_d[back]) == GATE_BEATS - 1 - (back - int'(idle_q));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // No sum leaves the 20-bit range, so none is held at a limit
      a_no_wrap : assert (!track_s3 || (raw_sum <= SUM_LIMIT_MAX && raw_sum >= SUM_LIMIT_MIN));
      a_no_overflow : assert (!track_s3 || !u_accum.overflow_s3[channel_q][position_q]);
      a_sum_bound : assert (!track_s3 || holds(raw_sum, prev_k_q + 1'b1));

      // The word holds the sum of its writer's k + 1 shots, and the writer
      // is the shot before the one that reads it
      h_word_sum : assert (!written_q || holds(wide_t'(memory_sum), written_k_q + 1'b1));
      h_writer : assert (!written_q || COUNT_W'(written_k_q) < COUNT_W'(MAX_SHOTS - 1));
      h_rewritten :
      assert (!rewritten_q || (written_q && written_k_q == prev_k_q && mode.write_mem));
      h_passed : assert (!track_passed || rewritten_q == mode.write_mem);
      h_not_passed : assert (track_passed || !rewritten_q);
      h_read_ready :
      assert (!(prev_q && mode.read_mem && !rewritten_q)
                             || (written_q && written_k_q + 1'b1 == prev_k_q));

      // Shot mode of the gate in progress
      h_sequence :
      assert (!prev_q || (prev_shots_q >= COUNT_W'(1)
                                       && prev_shots_q <= COUNT_W'(MAX_SHOTS)
                                       && COUNT_W'(prev_k_q) < prev_shots_q));
      h_mode :
      assert (!prev_q || (mode.read_mem == (prev_shots_q > COUNT_W'(1) && prev_k_q != '0)
                                   && mode.write_mem == (prev_shots_q > COUNT_W'(1)
                                                         && COUNT_W'(prev_k_q)
                                                            != prev_shots_q - COUNT_W'(1))));

      // Pipeline against the input beats
      h_valid :
      assert (u_accum.valid_s1 == valid_d[0] && u_accum.valid_s2 == valid_d[1]
                        && u_accum.valid_s3 == valid_d[2] && u_accum.valid_s4 == valid_d[3]);
      h_index :
      assert ((!valid_d[0] || u_accum.index_s1 == index_d[0])
                        && (!valid_d[1] || u_accum.ctrl_s2.index == index_d[1])
                        && (!valid_d[2] || u_accum.ctrl_s3.index == index_d[2])
                        && (!valid_d[3] || u_accum.ctrl_s4.index == index_d[3]));
      h_stage_mode :
      assert ((!valid_d[1] || u_accum.ctrl_s2.mode == mode)
                             && (!valid_d[2] || u_accum.ctrl_s3.mode == mode)
                             && (!valid_d[3] || u_accum.ctrl_s4.mode == mode));
      h_in_gate : assert (!(in_gate_q || valid_d != '0) || prev_q);
      h_history : assert (history_ok);
      h_beats :
      assert (in_gate_q ? (beats_q >= (GATE_BEAT_W + 1)'(1)
                                     && beats_q < (GATE_BEAT_W + 1)'(GATE_BEATS))
                                  : (!prev_q || beats_q == (GATE_BEAT_W + 1)'(GATE_BEATS)));
    end
  end

endmodule
