// ============================================================================
// slr_accum.sv : multi-shot histogram accumulator
// ============================================================================

module slr_accum
  import slr_pkg::*;
  import slr_accum_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        capture_accum_valid,
    input  cap_beat_t   capture_accum_beat,
    // Sequence number, time, generation and event flags go to the record
    // through the register unit, not through here
    /* verilator lint_off UNUSEDSIGNAL */
    input  shot_desc_t  capture_accum_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        accum_gain_valid,
    output acc_beat_t   accum_gain_beat,
    output acc_desc_t   accum_gain_desc,
    output logic        accum_regs_valid,
    output acc_result_t accum_regs_result
);

  // --------------------------------------------------------------------------
  // Types and limits
  // --------------------------------------------------------------------------

  localparam logic [SUM_W-1:0] SUM_MAX = {1'b0, {(SUM_W - 1) {1'b1}}};
  localparam logic [SUM_W-1:0] SUM_MIN = {1'b1, {(SUM_W - 1) {1'b0}}};

  if (BANK_WORDS * BANKS != GATE_BEATS || BANK_ADDR_W < 1) begin : g_bad_gate
    $error("slr_accum: %0d beats do not split into two banks", GATE_BEATS);
  end

  if (RMW_LATENCY % 2 != 1) begin : g_bad_rmw
    $error("slr_accum: read-to-write latency %0d is even", RMW_LATENCY);
  end

  typedef logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][GATE_W-1:0] samples_t;
  typedef logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][SUM_W-1:0] sums_t;
  typedef logic [CHANNELS-1:0][BEAT_SAMPLES-1:0] marks_t;

  typedef struct packed {
    logic [FRAC_W-1:0]                t0_frac;
    logic [DELAY_W-1:0]               delay;
    logic [DELAY_W-1:0]               bound_delay;
    logic [CHANNELS-1:0][NOISE_W-1:0] noise;
  } shot_data_t;

  // --------------------------------------------------------------------------
  // Shot mode
  // --------------------------------------------------------------------------

  logic       gate_start;
  logic       shot_last;
  logic       shot_multi;
  shot_mode_t shot_mode_new;
  shot_mode_t shot_mode_q;
  shot_data_t shot_data_q;

  assign gate_start = capture_accum_valid && capture_accum_beat.first;
  assign shot_multi = capture_accum_desc.info.shots > COUNT_W'(1);
  assign shot_last  = COUNT_W'(capture_accum_desc.info.k) == capture_accum_desc.info.shots
      - COUNT_W'(1);

  always_comb begin
    shot_mode_new.seq_start  = capture_accum_desc.info.k == '0;
    shot_mode_new.read_mem   = shot_multi && capture_accum_desc.info.k != '0;
    shot_mode_new.write_mem  = shot_multi && !shot_last;
    shot_mode_new.sum_record = shot_multi && shot_last;
    shot_mode_new.final_shot = shot_last;
    shot_mode_new.contribute = !capture_accum_desc.info.deferred;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shot_mode_q <= '0;
    end else if (gate_start) begin
      shot_mode_q <= shot_mode_new;
    end
  end

  always_ff @(posedge clk) begin
    if (gate_start) begin
      shot_data_q.t0_frac     <= capture_accum_desc.info.t0_frac;
      shot_data_q.delay       <= capture_accum_desc.info.delay;
      shot_data_q.bound_delay <= capture_accum_desc.info.bound_delay;
      shot_data_q.noise       <= capture_accum_desc.noise;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: input beat, memory read
  // --------------------------------------------------------------------------

  logic       [GATE_BEAT_W-1:0] beat_count_q;
  logic       [GATE_BEAT_W-1:0] beat_index;
  logic                         valid_s1;
  logic                         first_s1;
  logic                         last_s1;
  logic       [GATE_BEAT_W-1:0] index_s1;
  beat_ctrl_t                   ctrl_s1;
  samples_t                     sample_s1;
  marks_t                       clip_s1;

  assign beat_index = capture_accum_beat.first ? '0 : beat_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      valid_s1     <= 1'b0;
      first_s1     <= 1'b0;
      last_s1      <= 1'b0;
      index_s1     <= '0;
    end else begin
      valid_s1 <= capture_accum_valid;
      if (capture_accum_valid) begin
        beat_count_q <= beat_index + 1'b1;
        first_s1     <= capture_accum_beat.first;
        last_s1      <= capture_accum_beat.last;
        index_s1     <= beat_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_accum_valid) begin
      sample_s1 <= capture_accum_beat.sample;
      clip_s1   <= capture_accum_beat.clip;
    end
  end

  always_comb begin
    ctrl_s1.first = first_s1;
    ctrl_s1.last  = last_s1;
    ctrl_s1.index = index_s1;
    ctrl_s1.mode  = shot_mode_q;
  end

  // --------------------------------------------------------------------------
  // Sequence sums
  // --------------------------------------------------------------------------

  // Updated with each shot's first beat. The last shot of a sequence reads
  // them for its record, and the next shot with k = 0 starts them again.
  logic                                   seq_update;
  logic [   COUNT_W-1:0]                  seq_count_q;
  logic [FRAC_SUM_W-1:0]                  seq_frac_q;
  logic [  CHANNELS-1:0][NOISE_SUM_W-1:0] seq_noise_q;

  assign seq_update = valid_s1 && first_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_count_q <= '0;
    end else if (seq_update) begin
      seq_count_q <= (shot_mode_q.seq_start ? '0 : seq_count_q) + COUNT_W'(shot_mode_q.contribute);
    end
  end

  always_ff @(posedge clk) begin
    if (seq_update) begin
      seq_frac_q <= (shot_mode_q.seq_start ? '0 : seq_frac_q)
          + (shot_mode_q.contribute ? FRAC_SUM_W'(shot_data_q.t0_frac) : '0);
      for (int ch = 0; ch < CHANNELS; ch++) begin
        seq_noise_q[ch] <= (shot_mode_q.seq_start ? '0 : seq_noise_q[ch])
            + (shot_mode_q.contribute ? NOISE_SUM_W'(shot_data_q.noise[ch]) : '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: memory access
  // --------------------------------------------------------------------------

  logic       valid_s2;
  beat_ctrl_t ctrl_s2;
  samples_t   sample_s2;
  marks_t     clip_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      ctrl_s2  <= '0;
    end else begin
      valid_s2 <= valid_s1;
      if (valid_s1) begin
        ctrl_s2 <= ctrl_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      sample_s2 <= sample_s1;
      clip_s2   <= clip_s1;
    end
  end

  // Banks by beat parity. Beat i is read from bank i & 1 in stage 1 while
  // beat i - RMW_LATENCY is written back from stage 4 to the other bank.
  logic                                          read_s1;
  logic                                          write_s4;
  logic       [BANK_ADDR_W-1:0]                  read_addr;
  logic       [BANK_ADDR_W-1:0]                  write_addr;
  logic       [ RAM_WORD_W-1:0]                  write_word;
  logic       [      BANKS-1:0]                  bank_read;
  logic       [      BANKS-1:0]                  bank_write;
  logic       [      BANKS-1:0][BANK_ADDR_W-1:0] bank_addr;
  logic       [      BANKS-1:0][ RAM_WORD_W-1:0] bank_rdata;
  // Pad bits of the memory word are written as zeros and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ RAM_WORD_W-1:0]                  read_word;
  /* verilator lint_on UNUSEDSIGNAL */
  acc_word_t                                     read_fields;
  beat_ctrl_t                                    ctrl_s4;
  acc_word_t                                     acc_word_s4;

  assign read_s1    = valid_s1 && ctrl_s1.mode.read_mem;
  assign read_addr  = ctrl_s1.index[GATE_BEAT_W-1:1];
  assign write_addr = ctrl_s4.index[GATE_BEAT_W-1:1];
  assign write_word = RAM_WORD_W'(acc_word_s4);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_read[bank]  = read_s1 && (ctrl_s1.index[0] == 1'(bank));
    assign bank_write[bank] = write_s4 && (ctrl_s4.index[0] == 1'(bank));
    assign bank_addr[bank]  = bank_write[bank] ? write_addr : read_addr;

    slr_ram_sp #(
        .WORDS(BANK_WORDS),
        .WIDTH(RAM_WORD_W)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_read[bank] || bank_write[bank]),
        .we   (bank_write[bank]),
        .addr (bank_addr[bank]),
        .wdata(write_word),
        .rdata(bank_rdata[bank])
    );
  end

  assign read_word   = bank_rdata[ctrl_s2.index[0]];
  assign read_fields = acc_word_t'(read_word[WORD_W-1:0]);

  // --------------------------------------------------------------------------
  // Stage 3: memory word and own samples
  // --------------------------------------------------------------------------

  logic       valid_s3;
  beat_ctrl_t ctrl_s3;
  sums_t      base_s3;
  marks_t     base_clip_s3;
  samples_t   sample_s3;
  marks_t     clip_s3;
  samples_t   addend_s3;
  marks_t     addend_clip_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      ctrl_s3  <= '0;
    end else begin
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        ctrl_s3 <= ctrl_s2;
      end
    end
  end

  // Shots that do not read start from zero. The contribution is selected
  // here, a stage ahead of the adders, because the shot's mode bit would
  // otherwise fan out to every adder input on the path into stage 4.
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      base_s3        <= ctrl_s2.mode.read_mem ? read_fields.total : '0;
      base_clip_s3   <= ctrl_s2.mode.read_mem ? read_fields.clip : '0;
      sample_s3      <= sample_s2;
      clip_s3        <= clip_s2;
      addend_s3      <= ctrl_s2.mode.contribute ? sample_s2 : '0;
      addend_clip_s3 <= ctrl_s2.mode.contribute ? clip_s2 : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: add and saturate
  // --------------------------------------------------------------------------

  sums_t acc_sum_s3;
  marks_t acc_clip_s3;
  marks_t overflow_s3;
  sums_t out_sum_s3;
  marks_t out_clip_s3;
  logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][RAW_SUM_W-1:0] raw_sum_s3;

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int s = 0; s < BEAT_SAMPLES; s++) begin
        raw_sum_s3[ch][s] = RAW_SUM_W'(signed'(base_s3[ch][s]))
            + RAW_SUM_W'(signed'(addend_s3[ch][s]));
        overflow_s3[ch][s] = raw_sum_s3[ch][s][RAW_SUM_W-1] != raw_sum_s3[ch][s][RAW_SUM_W-2];
        if (!overflow_s3[ch][s]) begin
          acc_sum_s3[ch][s] = raw_sum_s3[ch][s][SUM_W-1:0];
        end else if (raw_sum_s3[ch][s][RAW_SUM_W-1]) begin
          acc_sum_s3[ch][s] = SUM_MIN;
        end else begin
          acc_sum_s3[ch][s] = SUM_MAX;
        end
        out_sum_s3[ch][s] = ctrl_s3.mode.sum_record ? acc_sum_s3[ch][s]
            : SUM_W'(signed'(sample_s3[ch][s]));
      end
    end
    acc_clip_s3 = base_clip_s3 | addend_clip_s3;
    out_clip_s3 = ctrl_s3.mode.sum_record ? acc_clip_s3 : clip_s3;
  end

  logic   valid_s4;
  sums_t  out_sum_s4;
  marks_t out_clip_s4;
  marks_t overflow_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4    <= 1'b0;
      ctrl_s4     <= '0;
      overflow_s4 <= '0;
    end else begin
      valid_s4 <= valid_s3;
      if (valid_s3) begin
        ctrl_s4     <= ctrl_s3;
        overflow_s4 <= (ctrl_s3.mode.write_mem || ctrl_s3.mode.sum_record) ? overflow_s3 : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      out_sum_s4  <= out_sum_s3;
      out_clip_s4 <= out_clip_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && ctrl_s3.mode.write_mem) begin
      acc_word_s4.total <= acc_sum_s3;
      acc_word_s4.clip  <= acc_clip_s3;
    end
  end

  assign write_s4 = valid_s4 && ctrl_s4.mode.write_mem;

  // --------------------------------------------------------------------------
  // Output beats and descriptor
  // --------------------------------------------------------------------------

  acc_desc_t desc_q;

  always_ff @(posedge clk) begin
    if (valid_s3 && ctrl_s3.first) begin
      if (ctrl_s3.mode.sum_record) begin
        desc_q.count     <= seq_count_q;
        desc_q.noise_sum <= seq_noise_q;
      end else begin
        desc_q.count <= COUNT_W'(1);
        for (int ch = 0; ch < CHANNELS; ch++) begin
          desc_q.noise_sum[ch] <= NOISE_SUM_W'(shot_data_q.noise[ch]);
        end
      end
    end
  end

  assign accum_gain_valid      = valid_s4;
  assign accum_gain_beat.first = ctrl_s4.first;
  assign accum_gain_beat.last  = ctrl_s4.last;
  assign accum_gain_beat.sum   = out_sum_s4;
  assign accum_gain_beat.clip  = out_clip_s4;
  assign accum_gain_desc       = desc_q;

  // --------------------------------------------------------------------------
  // Fraction mean
  // --------------------------------------------------------------------------

  // Started two cycles after the last shot's first beat, when the sequence
  // sums include that shot. The tag marks n = 0, whose mean is 0.
  logic              frac_div_in_valid;
  logic              frac_div_in_empty;
  logic              frac_div_out_valid;
  logic [FRAC_W-1:0] frac_div_quotient;
  logic              frac_div_out_empty;
  logic [FRAC_W-1:0] frac_mean_q;

  assign frac_div_in_valid = valid_s2 && ctrl_s2.first && ctrl_s2.mode.sum_record;
  assign frac_div_in_empty = seq_count_q == '0;

  slr_div #(
      .DIVIDEND_W(FRAC_SUM_W),
      .DIVISOR_W (COUNT_W),
      .QUOTIENT_W(FRAC_W),
      .TAG_W     (1)
  ) u_frac_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (frac_div_in_valid),
      .in_dividend (seq_frac_q),
      .in_divisor  (seq_count_q),
      .in_tag      (frac_div_in_empty),
      .out_valid   (frac_div_out_valid),
      .out_quotient(frac_div_quotient),
      .out_tag     (frac_div_out_empty)
  );

  always_ff @(posedge clk) begin
    if (frac_div_out_valid) begin
      frac_mean_q <= frac_div_out_empty ? '0 : frac_div_quotient;
    end
  end

  // --------------------------------------------------------------------------
  // Record result
  // --------------------------------------------------------------------------

  logic        saturated_q;
  logic        saturated_next;
  logic        result_valid_q;
  acc_result_t result_q;

  // Sticky over the sequence, so that a sum held at a limit by an earlier
  // shot still flags the record
  assign saturated_next = ((ctrl_s4.first && ctrl_s4.mode.seq_start) ? 1'b0 : saturated_q)
      || (|overflow_s4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q    <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= valid_s4 && ctrl_s4.last;
      if (valid_s4) begin
        saturated_q <= saturated_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4 && ctrl_s4.last) begin
      result_q.final_shot <= ctrl_s4.mode.final_shot;
      result_q.sum_record <= ctrl_s4.mode.sum_record;
      if (ctrl_s4.mode.sum_record) begin
        result_q.saturated <= saturated_next;
        result_q.count     <= seq_count_q;
        result_q.t0_frac   <= frac_mean_q;
        result_q.delay     <= shot_data_q.bound_delay;
      end else begin
        result_q.saturated <= 1'b0;
        result_q.count     <= COUNT_W'(1);
        result_q.t0_frac   <= shot_data_q.t0_frac;
        result_q.delay     <= shot_data_q.delay;
      end
    end
  end

  assign accum_regs_valid  = result_valid_q;
  assign accum_regs_result = result_q;

endmodule
