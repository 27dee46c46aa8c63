// ============================================================================
// slr_gain.sv : channel combination and range gain
// ============================================================================

module slr_gain
  import slr_pkg::*;
#(
    // Both lanes' samples of one beat
    localparam int unsigned PHASE_SAMPLE_W = NUM_LANES * BEAT_SAMPLES * LANE_W
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // The unit reads only the combination and gain fields of the set
    /* verilator lint_off UNUSEDSIGNAL */
    input  proc_set_t                                         regs_gain_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              regs_gain_table_bank,
    input  table_req_t                                        regs_gain_table_req,
    output table_rsp_t                                        gain_regs_table_rsp,
    input  logic                                              accum_gain_valid,
    input  acc_beat_t                                         accum_gain_beat,
    input  acc_desc_t                                         accum_gain_desc,
    output logic                                              gain_mfilt_valid,
    output lane_beat_t                                        gain_mfilt_beat,
    output lane_desc_t                                        gain_mfilt_desc,
    output logic       [BEAT_SAMPLES-1:0][PHASE_SAMPLE_W-1:0] gain_mfilt_phase_sample
);

  // --------------------------------------------------------------------------
  // Widths and stages
  // --------------------------------------------------------------------------

  localparam int unsigned GREEN_CHANNELS = CHANNELS - 1;
  localparam int unsigned TREE_LEVELS = 3;
  localparam int unsigned TREE_LEAVES = 2 ** TREE_LEVELS;
  localparam int unsigned PRODUCT_W = SUM_W + WEIGHT_W;
  localparam int unsigned SUM_SPLIT_W = SUM_W / 2;
  localparam int unsigned PART_W = SUM_SPLIT_W + WEIGHT_W + 1;
  localparam int unsigned COMBINED_W = PRODUCT_W + TREE_LEVELS;
  localparam int unsigned SHIFTED_W = COMBINED_W + 1;
  localparam int unsigned GAIN_FRAC_W = 12;
  localparam int unsigned GAINED_W = LANE_W + GAIN_W;
  localparam int unsigned ROUNDED_W = GAINED_W - GAIN_FRAC_W;
  localparam int unsigned GAIN_PARTS = 4;
  localparam int unsigned GAIN_DIGIT_W = GAIN_W / GAIN_PARTS;
  localparam int unsigned GAIN_PART_W = LANE_W + GAIN_DIGIT_W + 1;
  localparam int unsigned GAIN_CARRY_W = 3;
  localparam int unsigned LOW_SUM_W = GAIN_FRAC_W + GAIN_CARRY_W;

  // Stage of the gain multiply, and the cycles from stream_start to the
  // first value of the table reader
  localparam int unsigned GAIN_STAGE = 7;
  localparam int unsigned STAGES = 8;
  localparam int unsigned TABLE_LATENCY = 5;
  localparam int unsigned START_STAGE = GAIN_STAGE - 1 - TABLE_LATENCY;

  localparam logic signed [LANE_W-1:0] LANE_MAX = {1'b0, {(LANE_W - 1) {1'b1}}};
  localparam logic signed [LANE_W-1:0] LANE_MIN = {1'b1, {(LANE_W - 1) {1'b0}}};

  if (GREEN_CHANNELS > TREE_LEAVES || GREEN_CHANNELS < 1) begin : g_bad_channels
    $error("slr_gain: %0d green channels do not fit the tree", GREEN_CHANNELS);
  end

  if (GAIN_PARTS * GAIN_DIGIT_W != GAIN_W || GAIN_PARTS * 2 ** GAIN_FRAC_W > 2 ** LOW_SUM_W)
  begin : g_bad_gain_parts
    $error("slr_gain: the low sum of %0d gain parts does not fit", GAIN_PARTS);
  end

  if (START_STAGE < 1) begin : g_bad_table_latency
    $error("slr_gain: table latency %0d leaves no stage to start from", TABLE_LATENCY);
  end

  typedef struct packed {
    logic                                   first;
    logic                                   last;
    logic [NUM_LANES-1:0][BEAT_SAMPLES-1:0] clip;
  } stage_tag_t;

  typedef struct packed {
    logic [CHANNELS-1:0] enable;
    logic [SHIFT_W-1:0]  combine_shift;
    logic [1:0]          gain_step;
  } gain_set_t;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  // The unit keeps its own copy, taken in every cycle without a beat in the
  // pipeline. A gate is then processed with the set that was active in the
  // cycle before its first beat, and the multipliers start from local flops.
  logic      [        STAGES:1]                             stage_valid_q;
  logic                                                     unit_busy;
  gain_set_t                                                settings_next;
  gain_set_t                                                settings_q;
  logic      [    CHANNELS-1:0][WEIGHT_W-1:0]               weight_next;

  // The weights have one copy for each bin of the weight multiply and one
  // for the noise path, and the NIR gain one for each bin of the gain
  // multiply, so a bit of either drives one multiplier. dont_touch stops
  // synthesis from joining the equal copies back into one register.
  (* dont_touch = "true" *)
  logic      [BEAT_SAMPLES-1:0][CHANNELS-1:0][WEIGHT_W-1:0] bin_weight_q;
  (* dont_touch = "true" *)
  logic      [    CHANNELS-1:0][WEIGHT_W-1:0]               noise_weight_q;
  (* dont_touch = "true" *)
  logic      [BEAT_SAMPLES-1:0][  GAIN_W-1:0]               bin_nir_gain_q;

  assign unit_busy = accum_gain_valid || |stage_valid_q;

  always_comb begin
    settings_next.enable        = regs_gain_settings.ch_enable;
    settings_next.combine_shift = regs_gain_settings.combine_shift;
    settings_next.gain_step     = regs_gain_settings.gain_step;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      weight_next[ch] = regs_gain_settings.ch_enable[ch] ? regs_gain_settings.weight[ch] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_q     <= '0;
      bin_weight_q   <= '0;
      noise_weight_q <= '0;
      bin_nir_gain_q <= '0;
    end else if (!unit_busy) begin
      settings_q     <= settings_next;
      bin_weight_q   <= {BEAT_SAMPLES{weight_next}};
      noise_weight_q <= weight_next;
      bin_nir_gain_q <= {BEAT_SAMPLES{regs_gain_settings.nir_gain}};
    end
  end

  // --------------------------------------------------------------------------
  // Stage control
  // --------------------------------------------------------------------------

  stage_tag_t stage_tag_q[STAGES+1];
  stage_tag_t input_tag;

  always_comb begin
    input_tag.first = accum_gain_beat.first;
    input_tag.last  = accum_gain_beat.last;
    for (int bin = 0; bin < BEAT_SAMPLES; bin++) begin
      input_tag.clip[LANE_GREEN][bin] = 1'b0;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (ch != NIR_CHANNEL && settings_q.enable[ch] && accum_gain_beat.clip[ch][bin]) begin
          input_tag.clip[LANE_GREEN][bin] = 1'b1;
        end
      end
      input_tag.clip[LANE_NIR][bin] = settings_q.enable[NIR_CHANNEL]
          && accum_gain_beat.clip[NIR_CHANNEL][bin];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-1:1], accum_gain_valid};
    end
  end

  assign stage_tag_q[0] = input_tag;

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage_tag
    logic stage_enable;

    assign stage_enable = (stage == 1) ? accum_gain_valid : stage_valid_q[stage-1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_tag_q[stage] <= '0;
      end else if (stage_enable) begin
        stage_tag_q[stage] <= stage_tag_q[stage-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: channel weights in two partial products
  // --------------------------------------------------------------------------

  // Each input sum is split into its high and low halves, so each partial
  // product is 10 x 9. Stage 2 puts the halves back together.
  logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][SUM_W-1:0] input_sum;
  logic signed [SUM_W-SUM_SPLIT_W-1:0] sum_high[CHANNELS][BEAT_SAMPLES];
  logic signed [SUM_SPLIT_W:0] sum_low[CHANNELS][BEAT_SAMPLES];
  logic signed [PART_W-1:0] green_high_product_s1[BEAT_SAMPLES][TREE_LEAVES];
  logic signed [PART_W-1:0] green_low_product_s1[BEAT_SAMPLES][TREE_LEAVES];
  logic signed [PART_W-1:0] nir_high_product_s1[BEAT_SAMPLES];
  logic signed [PART_W-1:0] nir_low_product_s1[BEAT_SAMPLES];

  assign input_sum = accum_gain_beat.sum;

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int bin = 0; bin < BEAT_SAMPLES; bin++) begin
        sum_high[ch][bin] = $signed(input_sum[ch][bin][SUM_W-1:SUM_SPLIT_W]);
        sum_low[ch][bin]  = $signed({1'b0, input_sum[ch][bin][SUM_SPLIT_W-1:0]});
      end
    end
  end

  for (genvar leaf = 0; leaf < TREE_LEAVES; leaf++) begin : g_green_product
    if (leaf < GREEN_CHANNELS) begin : g_channel
      localparam int unsigned CHANNEL = (leaf < NIR_CHANNEL) ? leaf : leaf + 1;

      for (genvar bin = 0; bin < BEAT_SAMPLES; bin++) begin : g_bin
        logic signed [WEIGHT_W:0] weight;

        assign weight = $signed({1'b0, bin_weight_q[bin][CHANNEL]});

        always_ff @(posedge clk) begin
          if (accum_gain_valid) begin
            green_high_product_s1[bin][leaf] <= sum_high[CHANNEL][bin] * weight;
            green_low_product_s1[bin][leaf]  <= sum_low[CHANNEL][bin] * weight;
          end
        end
      end
    end else begin : g_empty
      for (genvar bin = 0; bin < BEAT_SAMPLES; bin++) begin : g_bin
        assign green_high_product_s1[bin][leaf] = '0;
        assign green_low_product_s1[bin][leaf]  = '0;
      end
    end
  end

  for (genvar bin = 0; bin < BEAT_SAMPLES; bin++) begin : g_nir_product
    logic signed [WEIGHT_W:0] weight;

    assign weight = $signed({1'b0, bin_weight_q[bin][NIR_CHANNEL]});

    always_ff @(posedge clk) begin
      if (accum_gain_valid) begin
        nir_high_product_s1[bin] <= sum_high[NIR_CHANNEL][bin] * weight;
        nir_low_product_s1[bin]  <= sum_low[NIR_CHANNEL][bin] * weight;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 2 to 4: green adder tree
  // --------------------------------------------------------------------------

  logic signed [PRODUCT_W-1:0] green_product[BEAT_SAMPLES][TREE_LEAVES];
  logic signed [PRODUCT_W-1:0] nir_product[BEAT_SAMPLES];
  logic signed [PRODUCT_W:0] green_sum_s2[BEAT_SAMPLES][4];
  logic signed [PRODUCT_W+1:0] green_sum_s3[BEAT_SAMPLES][2];
  logic signed [PRODUCT_W-1:0] nir_product_s2[BEAT_SAMPLES];
  logic signed [PRODUCT_W-1:0] nir_product_s3[BEAT_SAMPLES];
  logic signed [COMBINED_W-1:0] lane_sum_s4[NUM_LANES][BEAT_SAMPLES];

  always_comb begin
    for (int bin = 0; bin < BEAT_SAMPLES; bin++) begin
      for (int leaf = 0; leaf < TREE_LEAVES; leaf++) begin
        green_product[bin][leaf] = (PRODUCT_W'(green_high_product_s1[bin][leaf]) <<< SUM_SPLIT_W)
            + PRODUCT_W'(green_low_product_s1[bin][leaf]);
      end
      nir_product[bin] = (PRODUCT_W'(nir_high_product_s1[bin]) <<< SUM_SPLIT_W)
          + PRODUCT_W'(nir_low_product_s1[bin]);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      for (int bin = 0; bin < BEAT_SAMPLES; bin++) begin
        for (int node = 0; node < 4; node++) begin
          green_sum_s2[bin][node] <= green_product[bin][2*node] + green_product[bin][2*node+1];
        end
        nir_product_s2[bin] <= nir_product[bin];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      for (int bin = 0; bin < BEAT_SAMPLES; bin++) begin
        for (int node = 0; node < 2; node++) begin
          green_sum_s3[bin][node] <= green_sum_s2[bin][2*node] + green_sum_s2[bin][2*node+1];
        end
        nir_product_s3[bin] <= nir_product_s2[bin];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[3]) begin
      for (int bin = 0; bin < BEAT_SAMPLES; bin++) begin
        lane_sum_s4[LANE_GREEN][bin] <= green_sum_s3[bin][0] + green_sum_s3[bin][1];
        lane_sum_s4[LANE_NIR][bin]   <= COMBINED_W'(nir_product_s3[bin]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 5 and 6: combine shift, rounding and saturation
  // --------------------------------------------------------------------------

  // rshr(v, s) is formed as ((2v >>> s) + 1) >>> 1, which also holds for
  // s = 0, so the shift and the rounding increment sit in separate stages.
  logic signed [SHIFTED_W-1:0] lane_shifted_s5[NUM_LANES][BEAT_SAMPLES];
  logic signed [LANE_W-1:0]    lane_combined_s6[NUM_LANES][BEAT_SAMPLES];

  always_ff @(posedge clk) begin
    if (stage_valid_q[4]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int bin = 0; bin < BEAT_SAMPLES; bin++) begin
          lane_shifted_s5[lane][bin] <= $signed({lane_sum_s4[lane][bin], 1'b0}) >>>
              settings_q.combine_shift;
        end
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_combine_round
    for (genvar bin = 0; bin < BEAT_SAMPLES; bin++) begin : g_bin
      logic signed [ SHIFTED_W-1:0] incremented;
      logic signed [COMBINED_W-1:0] rounded;

      assign incremented = lane_shifted_s5[lane][bin] + SHIFTED_W'(1);
      assign rounded     = COMBINED_W'(incremented >>> 1);

      always_ff @(posedge clk) begin
        if (stage_valid_q[5]) begin
          if (rounded > COMBINED_W'(LANE_MAX)) begin
            lane_combined_s6[lane][bin] <= LANE_MAX;
          end else if (rounded < COMBINED_W'(LANE_MIN)) begin
            lane_combined_s6[lane][bin] <= LANE_MIN;
          end else begin
            lane_combined_s6[lane][bin] <= LANE_W'(rounded);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Range gain table
  // --------------------------------------------------------------------------

  logic                                 table_stream_start;
  logic                                 table_stream_stop;
  logic                                 table_stream_valid;
  logic [BEAT_SAMPLES-1:0][TABLE_W-1:0] table_stream_value;

  // The stream starts so that the first value meets the first beat at the
  // gain multiply, and stops once the last value is out.
  assign table_stream_start = stage_valid_q[START_STAGE] && stage_tag_q[START_STAGE].first;
  assign table_stream_stop  = stage_valid_q[GAIN_STAGE-1] && stage_tag_q[GAIN_STAGE-1].last;

  slr_table_rd #(
      .BIN_W(GATE_BIN_W)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_active      (regs_gain_table_bank),
      .stream_start     (table_stream_start),
      .stream_origin    ('0),
      .stream_step_log2 (settings_q.gain_step),
      .stream_first_beat('0),
      .stream_stop      (table_stream_stop),
      .stream_valid     (table_stream_valid),
      .stream_value     (table_stream_value),
      .sw_req           (regs_gain_table_req.req),
      .sw_we            (regs_gain_table_req.we),
      .sw_addr          (regs_gain_table_req.addr),
      .sw_wdata         (regs_gain_table_req.wdata),
      .sw_ack           (gain_regs_table_rsp.ack),
      .sw_rdata         (gain_regs_table_rsp.rdata)
  );

  // --------------------------------------------------------------------------
  // Stage 7: gain multiply in four partial products
  // --------------------------------------------------------------------------

  // The gain is split into four 4-bit digits, so each partial product is
  // 18 x 5. The bits of the products below the rounding point are summed
  // here with the rounding bias, and only their carry goes on, so stage 8
  // adds the parts above the rounding point and that carry.
  localparam logic [LOW_SUM_W-1:0] GAIN_BIAS = LOW_SUM_W'(2 ** (GAIN_FRAC_W - 1));

  logic        [      GAIN_W-1:0] lane_gain         [   NUM_LANES] [BEAT_SAMPLES];
  logic signed [   ROUNDED_W-1:0] part_high         [   NUM_LANES] [BEAT_SAMPLES] [GAIN_PARTS];
  logic        [GAIN_CARRY_W-1:0] part_carry        [   NUM_LANES] [BEAT_SAMPLES];
  logic signed [   ROUNDED_W-1:0] lane_gain_part_s7 [   NUM_LANES] [BEAT_SAMPLES] [GAIN_PARTS];
  logic        [GAIN_CARRY_W-1:0] lane_gain_carry_s7[   NUM_LANES] [BEAT_SAMPLES];
  logic        [      GAIN_W-1:0] green_gain_s7     [BEAT_SAMPLES];

  always_comb begin
    for (int bin = 0; bin < BEAT_SAMPLES; bin++) begin
      lane_gain[LANE_GREEN][bin] = table_stream_value[bin];
      lane_gain[LANE_NIR][bin]   = bin_nir_gain_q[bin];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [LOW_SUM_W-1:0] low_sum;
        low_sum = GAIN_BIAS;
        for (int part = 0; part < GAIN_PARTS; part++) begin
          logic signed [GAIN_PART_W-1:0] product;
          logic signed [   GAINED_W-1:0] scaled;
          product = lane_combined_s6[lane][bin] *
              $signed({1'b0, lane_gain[lane][bin][GAIN_DIGIT_W*part+:GAIN_DIGIT_W]});
          scaled = GAINED_W'(product) <<< (GAIN_DIGIT_W * part);
          part_high[lane][bin][part] = ROUNDED_W'(scaled >>> GAIN_FRAC_W);
          low_sum = low_sum + LOW_SUM_W'(scaled[GAIN_FRAC_W-1:0]);
        end
        part_carry[lane][bin] = low_sum[LOW_SUM_W-1:GAIN_FRAC_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_stream_valid) begin
      for (int bin = 0; bin < BEAT_SAMPLES; bin++) begin
        green_gain_s7[bin] <= table_stream_value[bin];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[GAIN_STAGE-1]) begin
      lane_gain_part_s7  <= part_high;
      lane_gain_carry_s7 <= part_carry;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 8: gain sum, rounding and saturation
  // --------------------------------------------------------------------------

  logic signed [LANE_W-1:0] lane_sample_s8[NUM_LANES][BEAT_SAMPLES];
  logic [GAIN_W-1:0] green_gain_s8[BEAT_SAMPLES];

  // The filter forms its products from the samples as they enter its
  // window, so each of its phases gets a copy of its own. dont_touch stops
  // synthesis from joining the copies back into one high fan-out register.
  logic [NUM_LANES-1:0][BEAT_SAMPLES-1:0][LANE_W-1:0] lane_sample_next;
  (* dont_touch = "true" *)
  logic [BEAT_SAMPLES-1:0][PHASE_SAMPLE_W-1:0] phase_sample_s8;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_gain_round
    for (genvar bin = 0; bin < BEAT_SAMPLES; bin++) begin : g_bin
      logic signed [ROUNDED_W-1:0] carry;
      logic signed [ROUNDED_W-1:0] rounded;

      // floor((v x gain + 2^11) / 2^12)
      assign carry = ROUNDED_W'(lane_gain_carry_s7[lane][bin]);
      assign rounded = lane_gain_part_s7[lane][bin][0] + lane_gain_part_s7[lane][bin][1]
          + lane_gain_part_s7[lane][bin][2] + lane_gain_part_s7[lane][bin][3] + carry;

      always_comb begin
        if (rounded > ROUNDED_W'(LANE_MAX)) begin
          lane_sample_next[lane][bin] = LANE_MAX;
        end else if (rounded < ROUNDED_W'(LANE_MIN)) begin
          lane_sample_next[lane][bin] = LANE_MIN;
        end else begin
          lane_sample_next[lane][bin] = LANE_W'(rounded);
        end
      end

      always_ff @(posedge clk) begin
        if (stage_valid_q[GAIN_STAGE]) begin
          lane_sample_s8[lane][bin] <= lane_sample_next[lane][bin];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[GAIN_STAGE]) begin
      phase_sample_s8 <= {BEAT_SAMPLES{lane_sample_next}};
    end
  end

  assign gain_mfilt_phase_sample = phase_sample_s8;

  always_ff @(posedge clk) begin
    if (stage_valid_q[GAIN_STAGE]) begin
      green_gain_s8 <= green_gain_s7;
    end
  end

  // --------------------------------------------------------------------------
  // Lane noise
  // --------------------------------------------------------------------------

  // The noise path has as many stages as the data path, so the noise of a
  // gate is in its register from the gate's first output beat on.
  slr_gain_noise u_noise (
      .clk          (clk),
      .rst_n        (rst_n),
      .weight       (noise_weight_q),
      .combine_shift(settings_q.combine_shift),
      .desc_valid   (accum_gain_valid && accum_gain_beat.first),
      .desc         (accum_gain_desc),
      .noise        (gain_mfilt_desc)
  );

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------

  assign gain_mfilt_valid = stage_valid_q[STAGES];

  always_comb begin
    gain_mfilt_beat.first = stage_tag_q[STAGES].first;
    gain_mfilt_beat.last  = stage_tag_q[STAGES].last;
    gain_mfilt_beat.clip  = stage_tag_q[STAGES].clip;
    for (int bin = 0; bin < BEAT_SAMPLES; bin++) begin
      gain_mfilt_beat.green_gain[bin] = green_gain_s8[bin];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        gain_mfilt_beat.sample[lane][bin] = lane_sample_s8[lane][bin];
      end
    end
  end

endmodule
