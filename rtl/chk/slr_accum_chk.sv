// ============================================================================
// slr_accum_chk.sv : bound assertions for slr_accum
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */

module slr_accum_chk
  import slr_pkg::*;
  import slr_accum_pkg::*;
(
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        capture_accum_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input cap_beat_t                                                   capture_accum_beat,
    input shot_desc_t                                                  capture_accum_desc,
    input acc_beat_t                                                   accum_gain_beat,
    input acc_result_t                                                 accum_regs_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                        accum_gain_valid,
    input acc_desc_t                                                   accum_gain_desc,
    input logic                                                        accum_regs_valid,
    input logic        [   BANKS-1:0]                                  bank_read,
    input logic        [   BANKS-1:0]                                  bank_write,
    input logic        [   BANKS-1:0][ BANK_ADDR_W-1:0]                bank_addr,
    input logic                                                        valid_s3,
    input logic        [CHANNELS-1:0][BEAT_SAMPLES-1:0][RAW_SUM_W-1:0] raw_sum_s3,
    input logic                                                        frac_div_in_valid,
    input logic                                                        frac_div_out_valid
);

  localparam int unsigned STREAMS = 2;
  localparam int unsigned SHOT_ID_W = 32;
  localparam int unsigned SETTLE_W = $clog2(RESULT_LATENCY + 1);
  localparam int unsigned GAP_W = $clog2(GATE_GAP_MIN + 1);

  localparam logic signed [RAW_SUM_W-1:0] SUM_MAX = (2 ** (SUM_W - 1)) - 1;
  localparam logic signed [RAW_SUM_W-1:0] SUM_MIN = -(2 ** (SUM_W - 1));

  // --------------------------------------------------------------------------
  // Checker state
  // --------------------------------------------------------------------------

  // Failure count, read by testbenches
  int unsigned failures = 0;

  logic [STREAMS-1:0] stream_valid;
  logic [STREAMS-1:0] stream_first;
  logic [STREAMS-1:0] stream_last;
  logic [SETTLE_W-1:0] since_reset_q;
  logic settled;
  logic gate_start;

  assign stream_valid = {accum_gain_valid, capture_accum_valid};
  assign stream_first = {accum_gain_beat.first, capture_accum_beat.first};
  assign stream_last  = {accum_gain_beat.last, capture_accum_beat.last};
  assign gate_start   = capture_accum_valid && capture_accum_beat.first;

  // Latency checks look back RESULT_LATENCY cycles, so they wait that long
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (!settled) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  assign settled = (since_reset_q == SETTLE_W'(RESULT_LATENCY));

  // --------------------------------------------------------------------------
  // Beat streams
  // --------------------------------------------------------------------------

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    logic [GATE_BEAT_W:0] beats_q;
    logic                 in_gate_q;
    logic [GATE_BEAT_W:0] beat_index;

    assign beat_index = stream_first[stream] ? '0 : beats_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats_q   <= '0;
        in_gate_q <= 1'b0;
      end else if (stream_valid[stream]) begin
        beats_q   <= beat_index + 1'b1;
        in_gate_q <= !stream_last[stream];
      end
    end

    a_first_outside_gate :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[stream] && stream_first[stream] |-> !in_gate_q)
    else begin
      failures++;
      $error("slr_accum: stream %0d first beat inside a gate", stream);
    end

    a_beats_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n) in_gate_q |-> stream_valid[stream])
    else begin
      failures++;
      $error("slr_accum: stream %0d gap after beat %0d", stream, beats_q);
    end

    a_beat_in_gate :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[stream] |-> stream_first[stream] || in_gate_q)
    else begin
      failures++;
      $error("slr_accum: stream %0d beat outside a gate", stream);
    end

    a_last_at_gate_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[stream] |-> stream_last[stream] == (beat_index == (GATE_BEAT_W + 1)'(GATE_BEATS - 1)))
    else begin
      failures++;
      $error("slr_accum: stream %0d last flag %0b at beat %0d", stream, stream_last[stream],
             beat_index);
    end
  end

  // Idle cycles after each input gate
  logic [GAP_W-1:0] idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= GAP_W'(GATE_GAP_MIN);
    end else if (capture_accum_valid) begin
      idle_q <= '0;
    end else if (idle_q != GAP_W'(GATE_GAP_MIN)) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  a_gate_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_start |-> idle_q == GAP_W'(GATE_GAP_MIN))
  else begin
    failures++;
    $error("slr_accum: gate after only %0d idle cycles", idle_q);
  end

  // --------------------------------------------------------------------------
  // Shot order
  // --------------------------------------------------------------------------

  logic               prev_shot_q;
  logic [    K_W-1:0] prev_k_q;
  logic [COUNT_W-1:0] prev_shots_q;
  logic               next_in_sequence;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_shot_q  <= 1'b0;
      prev_k_q     <= '0;
      prev_shots_q <= '0;
    end else if (gate_start) begin
      prev_shot_q  <= 1'b1;
      prev_k_q     <= capture_accum_desc.info.k;
      prev_shots_q <= capture_accum_desc.info.shots;
    end
  end

  assign next_in_sequence = prev_shot_q
      && capture_accum_desc.info.k == prev_k_q + 1'b1
      && capture_accum_desc.info.shots == prev_shots_q;

  a_shots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_start |-> capture_accum_desc.info.shots >= COUNT_W'(1)
      && capture_accum_desc.info.shots <= COUNT_W'(MAX_SHOTS)
      && COUNT_W'(capture_accum_desc.info.k) < capture_accum_desc.info.shots)
  else begin
    failures++;
    $error("slr_accum: shot k = %0d of N = %0d", capture_accum_desc.info.k,
           capture_accum_desc.info.shots);
  end

  a_shot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_start |-> capture_accum_desc.info.k == '0 || next_in_sequence)
  else begin
    failures++;
    $error("slr_accum: shot k = %0d does not follow k = %0d", capture_accum_desc.info.k, prev_k_q);
  end

  // --------------------------------------------------------------------------
  // Memory
  // --------------------------------------------------------------------------

  // Every word read by a shot was written by the shot before it, and each
  // word is read and written at most once per shot
  logic [SHOT_ID_W-1:0] shot_id_q;
  logic [SHOT_ID_W-1:0] written_by_q[BANKS][BANK_WORDS];
  logic [SHOT_ID_W-1:0] read_by_q   [BANKS][BANK_WORDS];
  logic                 written_q   [BANKS][BANK_WORDS];
  logic                 read_q      [BANKS][BANK_WORDS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shot_id_q <= '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int word = 0; word < BANK_WORDS; word++) begin
          written_q[bank][word]    <= 1'b0;
          read_q[bank][word]       <= 1'b0;
          written_by_q[bank][word] <= '0;
          read_by_q[bank][word]    <= '0;
        end
      end
    end else begin
      if (gate_start) begin
        shot_id_q <= shot_id_q + 1'b1;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_write[bank]) begin
          written_q[bank][bank_addr[bank]]    <= 1'b1;
          written_by_q[bank][bank_addr[bank]] <= shot_id_q;
        end
        if (bank_read[bank]) begin
          read_q[bank][bank_addr[bank]]    <= 1'b1;
          read_by_q[bank][bank_addr[bank]] <= shot_id_q;
        end
      end
    end
  end

  // The shot of every memory access is the one that last started, because
  // its accesses end before the next gate can start
  logic shot_reads;
  logic shot_writes;

  assign shot_reads = prev_shots_q > COUNT_W'(1) && prev_k_q != '0;
  assign shot_writes = prev_shots_q > COUNT_W'(1)
      && COUNT_W'(prev_k_q) < prev_shots_q - COUNT_W'(1);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_read_by_reading_shot :
    assert property (@(posedge clk) disable iff (!rst_n) bank_read[bank] |-> shot_reads)
    else begin
      failures++;
      $error("slr_accum: bank %0d read by shot k = %0d of N = %0d", bank, prev_k_q, prev_shots_q);
    end

    a_write_by_writing_shot :
    assert property (@(posedge clk) disable iff (!rst_n) bank_write[bank] |-> shot_writes)
    else begin
      failures++;
      $error("slr_accum: bank %0d written by shot k = %0d of N = %0d", bank, prev_k_q,
             prev_shots_q);
    end

    a_no_bank_conflict :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_read[bank] && bank_write[bank]))
    else begin
      failures++;
      $error("slr_accum: read and write on bank %0d in one cycle", bank);
    end

    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_read[bank] |-> written_q[bank][bank_addr[bank]]
        && written_by_q[bank][bank_addr[bank]] == shot_id_q - 1'b1)
    else begin
      failures++;
      $error("slr_accum: bank %0d word %0d read before the previous shot wrote it", bank,
             bank_addr[bank]);
    end

    a_read_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_read[bank] |-> !read_q[bank][bank_addr[bank]]
        || read_by_q[bank][bank_addr[bank]] != shot_id_q)
    else begin
      failures++;
      $error("slr_accum: bank %0d word %0d read twice in a shot", bank, bank_addr[bank]);
    end

    a_write_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_write[bank] |-> !written_q[bank][bank_addr[bank]]
        || written_by_q[bank][bank_addr[bank]] != shot_id_q)
    else begin
      failures++;
      $error("slr_accum: bank %0d word %0d written twice in a shot", bank, bank_addr[bank]);
    end
  end

  // --------------------------------------------------------------------------
  // Sums
  // --------------------------------------------------------------------------

  logic sums_in_range;

  always_comb begin
    sums_in_range = 1'b1;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int s = 0; s < BEAT_SAMPLES; s++) begin
        if ($signed(raw_sum_s3[ch][s]) > SUM_MAX || $signed(raw_sum_s3[ch][s]) < SUM_MIN) begin
          sums_in_range = 1'b0;
        end
      end
    end
  end

  a_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 |-> sums_in_range)
  else begin
    failures++;
    $error("slr_accum: a sum left the %0d-bit range", SUM_W);
  end

  // --------------------------------------------------------------------------
  // Latency, descriptor and result
  // --------------------------------------------------------------------------

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> accum_gain_valid == $past(
      capture_accum_valid, ACCUM_LATENCY
  ))
  else begin
    failures++;
    $error("slr_accum: output beat not %0d cycles after its input beat", ACCUM_LATENCY);
  end

  a_flags_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && accum_gain_valid |-> accum_gain_beat.first == $past(
      capture_accum_beat.first, ACCUM_LATENCY
  ) && accum_gain_beat.last == $past(
      capture_accum_beat.last, ACCUM_LATENCY
  ))
  else begin
    failures++;
    $error("slr_accum: first or last flag moved in the pipeline");
  end

  a_desc_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      accum_gain_desc
  ) |-> accum_gain_valid && accum_gain_beat.first)
  else begin
    failures++;
    $error("slr_accum: descriptor changed away from a first beat");
  end

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      accum_gain_valid && accum_gain_beat.first |-> accum_gain_desc.count <= COUNT_W'(MAX_SHOTS))
  else begin
    failures++;
    $error("slr_accum: shot count %0d above %0d", accum_gain_desc.count, MAX_SHOTS);
  end

  a_one_result_per_gate :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> accum_regs_valid == $past(
      capture_accum_valid && capture_accum_beat.last, RESULT_LATENCY
  ))
  else begin
    failures++;
    $error("slr_accum: record result not %0d cycles after a gate's last beat", RESULT_LATENCY);
  end

  a_result_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      accum_regs_valid && !accum_regs_result.sum_record |-> accum_regs_result.count == COUNT_W'(1)
      && !accum_regs_result.saturated)
  else begin
    failures++;
    $error("slr_accum: single-shot record with %0d shots", accum_regs_result.count);
  end

  a_result_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      accum_regs_valid && accum_regs_result.sum_record |-> accum_regs_result.final_shot
      && accum_regs_result.count <= COUNT_W'(MAX_SHOTS))
  else begin
    failures++;
    $error("slr_accum: sum record with %0d shots", accum_regs_result.count);
  end

  // The fraction mean of the last shot is back from the divider by the cycle
  // in which the record result is registered
  logic frac_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_pending_q <= 1'b0;
    end else if (frac_div_in_valid) begin
      frac_pending_q <= 1'b1;
    end else if (frac_div_out_valid) begin
      frac_pending_q <= 1'b0;
    end
  end

  a_frac_before_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      accum_regs_valid && accum_regs_result.sum_record |-> $past(
      !frac_pending_q
  ))
  else begin
    failures++;
    $error("slr_accum: record result before its fraction mean");
  end

  // --------------------------------------------------------------------------
  // Memory map
  // --------------------------------------------------------------------------

  // Beat j of a gate is read from bank j mod 2 at word j / 2
  logic [GATE_BEAT_W-1:0] map_count_q;
  logic [GATE_BEAT_W-1:0] map_beat_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_count_q <= '0;
      map_beat_s1 <= '0;
    end else if (capture_accum_valid) begin
      map_beat_s1 <= capture_accum_beat.first ? '0 : map_count_q;
      map_count_q <= (capture_accum_beat.first ? '0 : map_count_q) + 1'b1;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_map
    a_read_map :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_read[bank] |-> map_beat_s1[0] == 1'(bank) &&
        bank_addr[bank] == map_beat_s1[GATE_BEAT_W-1:1])
    else begin
      failures++;
      $error("slr_accum: beat %0d read from bank %0d word %0d", map_beat_s1, bank, bank_addr[bank]);
    end
  end

endmodule

bind slr_accum slr_accum_chk u_slr_accum_chk (.*);

/* verilator lint_on SYNCASYNCNET */
