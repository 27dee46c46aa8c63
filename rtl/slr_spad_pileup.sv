// ============================================================================
// slr_spad_pileup.sv : pile-up correction of four bins per cycle
// ============================================================================

module slr_spad_pileup
  import slr_spad_pkg::*;
#(
    localparam int LATENCY = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    // Only the settings and the pre-gate counts are read from the descriptor
    /* verilator lint_off UNUSEDSIGNAL */
    input  spad_hist_desc_t     read_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  spad_raw_item_t      read_pileup_item,
    output spad_corr_item_t     pileup_pack_item,
    output spad_pileup_counts_t pileup_regs_counts
);

  // verilog_format: off
  localparam int ACC_W        = COUNT_W + $clog2(BINS_MAX + 1);
  localparam int ARMED_W      = ACC_W + 3;
  localparam int X_W          = 12;
  localparam int LOG_W        = $clog2(X_W) + LOG_FRAC;
  localparam int DIFF_W       = LOG_FRAC + 4;
  localparam int SCALE_W      = $bits(LN2_Q24) + SHOTS_W;
  localparam int SHOT_SLICES  = (SHOTS_W + 3) / 4;
  // Stages at which each step's result is registered
  localparam int SUMS_STAGE   = 5;
  localparam int CLASS_STAGE  = 6;
  localparam int COUNT_STAGE  = 7;
  localparam int LOG_STAGE    = 10;
  localparam int DIFF_STAGE   = 11;
  localparam int VALUE_STAGE  = 14;
  // verilog_format: on

  if (LOG_STAGE - CLASS_STAGE != 4 || VALUE_STAGE - DIFF_STAGE != 3
      || LATENCY != VALUE_STAGE + 2) begin : g_bad_stages
    $error("slr_spad_pileup: stage numbers disagree with the sub-module latencies");
  end

  typedef enum logic [1:0] {
    SELECT_PRODUCT   = 2'd0,
    SELECT_ZERO      = 2'd1,
    SELECT_SATURATED = 2'd2,
    SELECT_RAW       = 2'd3
  } select_e;

  typedef struct packed {
    spad_item_e         kind;
    logic               guard;
    logic               last;
    logic [ BEAM_W-1:0] beam;
    logic               raw;
    logic [SHOTS_W-1:0] shots;
  } side_t;

  typedef struct packed {
    select_e            select;
    logic [COUNT_W-1:0] count;
  } lane_t;

  typedef struct packed {
    logic no_info;
    logic saturated;
    logic negative;
    logic full;
  } flags_t;

  // --------------------------------------------------------------------------
  // Item pipeline
  // --------------------------------------------------------------------------

  logic [VALUE_STAGE:0] valid_q;
  side_t                side_q  [VALUE_STAGE+1];
  side_t                side_in;

  always_comb begin
    side_in.kind  = read_pileup_item.kind;
    side_in.guard = read_pileup_item.guard;
    side_in.last  = read_pileup_item.last;
    side_in.beam  = read_pileup_item.beam;
    side_in.raw   = !(read_desc.cfg.mode inside {MODE_DEAD, MODE_FIRST});
    side_in.shots = read_desc.shots;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[VALUE_STAGE-1:0], read_pileup_item.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (read_pileup_item.valid) begin
      side_q[0] <= side_in;
    end
  end

  for (genvar s = 1; s <= VALUE_STAGE; s++) begin : g_side
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        side_q[s] <= side_q[s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 0: input registers
  // --------------------------------------------------------------------------

  logic [WORD_BINS-1:0][COUNT_W-1:0] counts_q0;
  logic                              dead_q0;
  logic                              first_q0;
  logic [   DEAD_W-1:0]              dead_bins_q0;
  logic [PREGATE_W-1:0]              pregate_q0;

  always_ff @(posedge clk) begin
    if (read_pileup_item.valid) begin
      counts_q0    <= read_pileup_item.counts;
      dead_q0      <= read_desc.cfg.mode == MODE_DEAD;
      first_q0     <= read_desc.cfg.mode == MODE_FIRST;
      dead_bins_q0 <= read_desc.cfg.dead_bins;
      pregate_q0   <= read_desc.pregate[read_pileup_item.beam];
    end
  end

  // --------------------------------------------------------------------------
  // Stages 1 to 5: armed-shot sums
  // --------------------------------------------------------------------------

  logic [WORD_BINS-1:0][ARMED_W-1:0] armed;
  logic [WORD_BINS-1:0][COUNT_W-1:0] sums_counts;

  slr_spad_pileup_sums u_sums (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_q[0]),
      .in_header   (side_q[0].kind == ITEM_HEADER),
      .in_word     (side_q[0].kind == ITEM_WORD),
      .in_counts   (counts_q0),
      .in_dead     (dead_q0),
      .in_first    (first_q0),
      .in_dead_bins(dead_bins_q0),
      .in_shots    (side_q[0].shots),
      .in_pregate  (pregate_q0),
      .out_armed   (armed),
      .out_counts  (sums_counts)
  );

  // --------------------------------------------------------------------------
  // Stage 6: bin classes and logarithm arguments
  // --------------------------------------------------------------------------

  // Classes are tested in order: raw mode, 2A <= 0, then 2h >= 2A. Only the
  // bins of output words are counted, and raw mode counts full bins only.
  logic                             output_word;
  lane_t  [WORD_BINS-1:0]           lane;
  flags_t [WORD_BINS-1:0]           flags;
  logic   [WORD_BINS-1:0][X_W-1:0]  x_high;
  logic   [WORD_BINS-1:0][X_W-1:0]  x_low;

  assign output_word = side_q[SUMS_STAGE].kind == ITEM_WORD && !side_q[SUMS_STAGE].guard;

  always_comb begin
    for (int l = 0; l < WORD_BINS; l++) begin
      logic signed [ARMED_W-1:0] armed_lane;
      logic signed [ARMED_W-1:0] remaining;
      logic                      no_info;
      logic                      saturated;
      logic                      full;

      armed_lane = $signed(armed[l]);
      remaining  = armed_lane - $signed(ARMED_W'({sums_counts[l], 1'b0}));
      no_info    = armed_lane <= 0;
      saturated  = !no_info && remaining <= 0;
      full       = sums_counts[l] == '1;

      lane[l].count = sums_counts[l];
      if (side_q[SUMS_STAGE].raw) begin
        lane[l].select = SELECT_RAW;
      end else if (no_info) begin
        lane[l].select = SELECT_ZERO;
      end else if (saturated) begin
        lane[l].select = SELECT_SATURATED;
      end else begin
        lane[l].select = SELECT_PRODUCT;
      end

      flags[l].no_info   = output_word && !side_q[SUMS_STAGE].raw && no_info;
      flags[l].saturated = output_word && !side_q[SUMS_STAGE].raw && saturated;
      flags[l].negative  = output_word && !side_q[SUMS_STAGE].raw && armed_lane < 0;
      flags[l].full      = output_word && full;

      // Both arguments lie in 1 to 2N for a corrected bin, and read 1 otherwise
      if (lane[l].select == SELECT_PRODUCT) begin
        x_high[l] = X_W'(armed_lane);
        x_low[l]  = X_W'(remaining);
      end else begin
        x_high[l] = X_W'(1);
        x_low[l]  = X_W'(1);
      end
    end
  end

  lane_t  [WORD_BINS-1:0]          lane_q      [CLASS_STAGE:VALUE_STAGE];
  flags_t [WORD_BINS-1:0]          flags_q6;
  logic   [WORD_BINS-1:0][X_W-1:0] x_high_q6;
  logic   [WORD_BINS-1:0][X_W-1:0] x_low_q6;

  always_ff @(posedge clk) begin
    if (valid_q[SUMS_STAGE]) begin
      lane_q[CLASS_STAGE] <= lane;
      flags_q6            <= flags;
      x_high_q6           <= x_high;
      x_low_q6            <= x_low;
    end
  end

  for (genvar s = CLASS_STAGE + 1; s <= VALUE_STAGE; s++) begin : g_lane
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        lane_q[s] <= lane_q[s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 7: class counts of the beam and of the word
  // --------------------------------------------------------------------------

  spad_bin_classes_t                     classes_q;
  spad_bin_classes_t                     classes_stage_q [COUNT_STAGE:VALUE_STAGE];
  spad_pileup_counts_t                   word_counts_q   [COUNT_STAGE:VALUE_STAGE];
  logic                [CLASS_INC_W-1:0] add_no_info;
  logic                [CLASS_INC_W-1:0] add_saturated;
  logic                [CLASS_INC_W-1:0] add_negative;
  logic                [CLASS_INC_W-1:0] add_full;

  always_comb begin
    add_no_info   = '0;
    add_saturated = '0;
    add_negative  = '0;
    add_full      = '0;
    for (int l = 0; l < WORD_BINS; l++) begin
      add_no_info   = add_no_info + CLASS_INC_W'(flags_q6[l].no_info);
      add_saturated = add_saturated + CLASS_INC_W'(flags_q6[l].saturated);
      add_negative  = add_negative + CLASS_INC_W'(flags_q6[l].negative);
      add_full      = add_full + CLASS_INC_W'(flags_q6[l].full);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      classes_q <= '0;
    end else if (valid_q[CLASS_STAGE] && side_q[CLASS_STAGE].kind == ITEM_HEADER) begin
      classes_q <= '0;
    end else if (valid_q[CLASS_STAGE] && side_q[CLASS_STAGE].kind == ITEM_WORD) begin
      classes_q.no_info   <= classes_q.no_info + CLASS_W'(add_no_info);
      classes_q.saturated <= classes_q.saturated + CLASS_W'(add_saturated);
      classes_q.negative  <= classes_q.negative + CLASS_W'(add_negative);
      classes_q.full      <= classes_q.full + CLASS_W'(add_full);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[CLASS_STAGE]) begin
      classes_stage_q[COUNT_STAGE] <= (side_q[CLASS_STAGE].kind == ITEM_TRAILER) ? classes_q : '0;
      word_counts_q[COUNT_STAGE]   <= '{saturated: add_saturated, full: add_full};
    end
  end

  for (genvar s = COUNT_STAGE + 1; s <= VALUE_STAGE; s++) begin : g_count
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        classes_stage_q[s] <= classes_stage_q[s-1];
        word_counts_q[s]   <= word_counts_q[s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 7 to 10: logarithms
  // --------------------------------------------------------------------------

  logic [WORD_BINS-1:0][LOG_W-1:0] log_high;
  logic [WORD_BINS-1:0][LOG_W-1:0] log_low;

  for (genvar l = 0; l < WORD_BINS; l++) begin : g_log
    slr_spad_pileup_log u_log_high (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[CLASS_STAGE]),
        .in_x    (x_high_q6[l]),
        .out_log (log_high[l])
    );

    slr_spad_pileup_log u_log_low (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[CLASS_STAGE]),
        .in_x    (x_low_q6[l]),
        .out_log (log_low[l])
    );
  end

  // --------------------------------------------------------------------------
  // Stages 10 and 11: log difference and the scale K N
  // --------------------------------------------------------------------------

  logic [SHOT_SLICES-1:0][SCALE_W-1:0] scale_part_q10;
  logic [    SCALE_W-1:0]              scale_q11;
  logic [WORD_BINS-1:0][DIFF_W-1:0]    diff_q11;

  always_ff @(posedge clk) begin
    if (valid_q[LOG_STAGE-1]) begin
      for (int k = 0; k < SHOT_SLICES; k++) begin
        scale_part_q10[k] <= SCALE_W'(LN2_Q24) * SCALE_W'(4'((side_q[LOG_STAGE-1].shots >> (4 * k))));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[LOG_STAGE]) begin
      logic [SCALE_W-1:0] scale;
      scale = '0;
      for (int k = 0; k < SHOT_SLICES; k++) begin
        scale = scale + (scale_part_q10[k] << (4 * k));
      end
      scale_q11 <= scale;
      for (int l = 0; l < WORD_BINS; l++) begin
        diff_q11[l] <= DIFF_W'(log_high[l] - log_low[l]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 12 to 14: corrected values
  // --------------------------------------------------------------------------

  logic [WORD_BINS-1:0][CORR_W-1:0] product;

  for (genvar l = 0; l < WORD_BINS; l++) begin : g_product
    slr_spad_pileup_product u_product (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_q[DIFF_STAGE]),
        .in_diff  (diff_q11[l]),
        .in_scale (scale_q11),
        .out_value(product[l])
    );
  end

  // --------------------------------------------------------------------------
  // Stage 15: output item
  // --------------------------------------------------------------------------

  logic                             value_word;
  logic [WORD_BINS-1:0][CORR_W-1:0] values;
  logic                             item_valid_q;
  spad_item_e                       item_kind_q;
  logic                             item_last_q;
  logic [   BEAM_W-1:0]             item_beam_q;
  logic [WORD_BINS-1:0][CORR_W-1:0] item_values_q;
  spad_bin_classes_t                item_classes_q;

  assign value_word = side_q[VALUE_STAGE].kind == ITEM_WORD;

  always_comb begin
    for (int l = 0; l < WORD_BINS; l++) begin
      case (lane_q[VALUE_STAGE][l].select)
        SELECT_RAW:       values[l] = {lane_q[VALUE_STAGE][l].count, CORR_FRAC'(0)};
        SELECT_ZERO:      values[l] = '0;
        SELECT_SATURATED: values[l] = CORR_SATURATED;
        SELECT_PRODUCT:   values[l] = product[l];
      endcase
      if (!value_word) begin
        values[l] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q       <= 1'b0;
      pileup_regs_counts <= '0;
    end else begin
      item_valid_q       <= valid_q[VALUE_STAGE] && !(value_word && side_q[VALUE_STAGE].guard);
      pileup_regs_counts <= (valid_q[VALUE_STAGE] && value_word && !side_q[VALUE_STAGE].guard) ?
          word_counts_q[VALUE_STAGE] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[VALUE_STAGE]) begin
      item_kind_q    <= side_q[VALUE_STAGE].kind;
      item_last_q    <= side_q[VALUE_STAGE].last;
      item_beam_q    <= side_q[VALUE_STAGE].beam;
      item_values_q  <= values;
      item_classes_q <= classes_stage_q[VALUE_STAGE];
    end
  end

  // Output port
  always_comb begin
    pileup_pack_item.valid   = item_valid_q;
    pileup_pack_item.kind    = item_kind_q;
    pileup_pack_item.last    = item_last_q;
    pileup_pack_item.beam    = item_beam_q;
    pileup_pack_item.values  = item_values_q;
    pileup_pack_item.classes = item_classes_q;
  end

endmodule
