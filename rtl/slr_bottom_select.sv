// ============================================================================
// slr_bottom_select.sv : bottom selection, fit, confidence and water path
// ============================================================================

module slr_bottom_select
  import slr_pkg::*;
  import slr_bottom_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic           [   SHALLOW_W-1:0]            regs_select_shallow_limit,
    input  logic           [    OFFSET_W-1:0]            regs_select_offset,
    input  logic           [  LANE_IDX_W-1:0]            start_select_lane,
    input  logic                                         surf_select_valid,
    input  logic           [   NUM_LANES-1:0][POS_W-1:0] surf_select_pos,
    input  logic           [   NUM_LANES-1:0]            surf_select_edge,
    input  logic                                         surf_select_nir,
    input  logic           [    MERGED_W-1:0]            cand_select_merged,
    input  logic           [LIST_ENTRIES-1:0]            list_select_valid,
    input  entry_t         [LIST_ENTRIES-1:0]            list_select_entry,
    input  logic                                         list_select_done,
    output logic                                         select_regs_valid,
    output bottom_result_t                               select_regs_result
);

  localparam int unsigned POS_SUM_W = POS_W + 2;
  localparam int unsigned FRAC_SUM_W = FRAC_W + 1;
  localparam int unsigned WATER_SUM_W = POS_W + 1;
  localparam int unsigned FIT_TAG_W = 2;
  localparam logic [GATE_BIN_W-1:0] EDGE_LOW = GATE_BIN_W'(EDGE_LOW_BIN);
  localparam logic [GATE_BIN_W-1:0] EDGE_HIGH = GATE_BIN_W'(EDGE_HIGH_BIN);
  localparam logic signed [POS_SUM_W-1:0] POS_MAX = POS_SUM_W'((1 << POS_W) - 1);
  localparam logic signed [WATER_SUM_W-1:0] WATER_MAX = WATER_SUM_W'((1 << WATER_PATH_W) - 1);

  typedef struct packed {
    logic fit;
    logic negative;
  } fit_tag_t;

  logic           [          POS_W-1:0] pos_start_q;
  logic                                 start_edge_q;
  logic           [     LANE_IDX_W-1:0] reported_lane;

  // Stage 1
  logic           [   LIST_ENTRIES-1:0] ok;
  logic           [   LIST_ENTRIES-1:0] chosen;
  logic                                 valid_s1;
  logic                                 found_s1;
  logic           [   LIST_ENTRIES-1:0] chosen_s1;

  // Stage 2
  entry_t                               entry;
  logic                                 valid_s2;
  logic                                 found_s2;
  logic           [         FILT_W-1:0] amp_s2;
  logic                                 edge_s2;
  logic           [        WIDTH_W-1:0] width_s2;
  logic signed    [      POS_SUM_W-1:0] base_s2;
  logic           [CONF_DIVIDEND_W-1:0] conf_dividend_s2;
  logic           [    THRESHOLD_W-1:0] conf_divisor_s2;
  logic           [ FIT_DIVIDEND_W-1:0] fit_dividend_s2;
  logic           [  FIT_DIVISOR_W-1:0] fit_divisor_s2;
  fit_tag_t                             fit_tag_s2;

  // Dividers
  logic                                 conf_out_valid;
  logic           [         CONF_W-1:0] conf_out_quotient;
  logic                                 conf_out_tag;
  logic           [         CONF_W-1:0] conf_q;
  logic                                 fit_out_valid;
  logic           [         FRAC_W-1:0] fit_out_quotient;
  fit_tag_t                             fit_out_tag;

  // Stage 3
  logic           [         FRAC_W-1:0] frac_magnitude;
  logic signed    [     FRAC_SUM_W-1:0] frac;
  logic signed    [      POS_SUM_W-1:0] pos_sum;
  logic                                 valid_s3;
  logic           [          POS_W-1:0] pos_s3;

  // Result
  logic signed    [    WATER_SUM_W-1:0] water_sum;
  logic           [   WATER_PATH_W-1:0] water_path;
  bottom_result_t                       result;

  // --------------------------------------------------------------------------
  // Start lane surface
  // --------------------------------------------------------------------------

  // A start lane other than the reported one has no SURF_EDGE of its own, so
  // its edge state is carried to the record separately
  assign reported_lane = surf_select_nir ? LANE_IDX_W'(LANE_NIR) : LANE_IDX_W'(LANE_GREEN);

  always_ff @(posedge clk) begin
    if (surf_select_valid) begin
      pos_start_q  <= surf_select_pos[start_select_lane];
      start_edge_q <= surf_select_edge[start_select_lane] && (start_select_lane != reported_lane);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: kept candidate with the largest bin that passes
  // --------------------------------------------------------------------------

  // Candidates never share a bin, so exactly one passing entry wins
  always_comb begin
    for (int index = 0; index < LIST_ENTRIES; index++) begin
      ok[index] = list_select_valid[index] && list_select_entry[index].pass;
    end
    for (int index = 0; index < LIST_ENTRIES; index++) begin
      chosen[index] = ok[index];
      for (int other = 0; other < LIST_ENTRIES; other++) begin
        if (other != index && ok[other]
            && list_select_entry[other].bin > list_select_entry[index].bin) begin
          chosen[index] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= list_select_done;
    end
  end

  always_ff @(posedge clk) begin
    if (list_select_done) begin
      found_s1  <= ok != '0;
      chosen_s1 <= chosen;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: chosen entry and divider operands
  // --------------------------------------------------------------------------

  always_comb begin
    entry = '0;
    for (int index = 0; index < LIST_ENTRIES; index++) begin
      if (chosen_s1[index]) begin
        entry = entry | list_select_entry[index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  // An entry without a fit divides 0 by 0, and its quotient is discarded
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      found_s2 <= found_s1;
      amp_s2 <= entry.amp;
      edge_s2 <= entry.bin < EDGE_LOW || entry.bin > EDGE_HIGH;
      width_s2 <= entry.width;
      base_s2             <= signed'(POS_SUM_W'({entry.bin, FRAC_W'(0)}))
                             + POS_SUM_W'(signed'(regs_select_offset));
      conf_dividend_s2 <= {entry.amp, CONF_SCALE'(0)};
      conf_divisor_s2 <= entry.threshold;
      fit_tag_s2.fit <= entry.fit;
      fit_tag_s2.negative <= entry.num_negative;
      fit_dividend_s2 <= entry.fit ? {entry.num_mag, FRAC_W'(0)} : '0;
      fit_divisor_s2 <= entry.fit ? {entry.den_half, 1'b0} : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Dividers
  // --------------------------------------------------------------------------

  // The confidence saturates at 31 and a threshold of 0 gives 31, as the
  // divider saturates
  slr_div #(
      .DIVIDEND_W(CONF_DIVIDEND_W),
      .DIVISOR_W (THRESHOLD_W),
      .QUOTIENT_W(CONF_W),
      .TAG_W     (1)
  ) u_conf_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_s2),
      .in_dividend (conf_dividend_s2),
      .in_divisor  (conf_divisor_s2),
      .in_tag      (found_s2),
      .out_valid   (conf_out_valid),
      .out_quotient(conf_out_quotient),
      .out_tag     (conf_out_tag)
  );

  always_ff @(posedge clk) begin
    if (conf_out_valid) begin
      conf_q <= conf_out_tag ? conf_out_quotient : '0;
    end
  end

  slr_div #(
      .DIVIDEND_W(FIT_DIVIDEND_W),
      .DIVISOR_W (FIT_DIVISOR_W),
      .QUOTIENT_W(FRAC_W),
      .TAG_W     (FIT_TAG_W)
  ) u_fit_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_s2),
      .in_dividend (fit_dividend_s2),
      .in_divisor  (fit_divisor_s2),
      .in_tag      (fit_tag_s2),
      .out_valid   (fit_out_valid),
      .out_quotient(fit_out_quotient),
      .out_tag     (fit_out_tag)
  );

  // --------------------------------------------------------------------------
  // Stage 3: fraction and position
  // --------------------------------------------------------------------------

  always_comb begin
    frac_magnitude = (fit_out_quotient > FRAC_W'(FRAC_LIMIT)) ? FRAC_W'(FRAC_LIMIT)
                                                               : fit_out_quotient;
    frac = '0;
    if (fit_out_tag.fit) begin
      frac = fit_out_tag.negative ? -signed'(FRAC_SUM_W'(frac_magnitude))
                                  : signed'(FRAC_SUM_W'(frac_magnitude));
    end
    pos_sum = base_s2 + POS_SUM_W'(frac);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= fit_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fit_out_valid) begin
      if (pos_sum < 0) begin
        pos_s3 <= '0;
      end else if (pos_sum > POS_MAX) begin
        pos_s3 <= POS_W'(POS_MAX);
      end else begin
        pos_s3 <= POS_W'(pos_sum);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  // Fields of a gate without a bottom are 0, except the flags of the start
  always_comb begin
    water_sum = signed'(WATER_SUM_W'(pos_s3)) - signed'(WATER_SUM_W'(pos_start_q));
    if (water_sum < 0) begin
      water_path = '0;
    end else if (water_sum > WATER_MAX) begin
      water_path = WATER_PATH_W'(WATER_MAX);
    end else begin
      water_path = WATER_PATH_W'(water_sum);
    end

    result         = '0;
    result.shallow = cand_select_merged > MERGED_W'(regs_select_shallow_limit);
    result.start_edge = start_edge_q;
    if (found_s2) begin
      result.found      = 1'b1;
      result.edge_hit   = edge_s2;
      result.pos        = pos_s3;
      result.amp        = amp_s2;
      result.width      = width_s2;
      result.conf       = conf_q;
      result.water_path = water_path;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_regs_valid <= 1'b0;
    end else begin
      select_regs_valid <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      select_regs_result <= result;
    end
  end

endmodule
