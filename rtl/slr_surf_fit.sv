// ============================================================================
// slr_surf_fit.sv : parabolic fit, position and lane results
// ============================================================================

module slr_surf_fit
  import slr_pkg::*;
  import slr_surf_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic         [NUM_LANES-1:0][OFFSET_W-1:0] surf_fit_offset,
    input  logic         [ TAIL_DISTANCE_W-1:0]        surf_fit_distance,
    input  logic                                       lane_fit_valid_s8,
    input  surf_peak_t   [NUM_LANES-1:0]               lane_fit_peak_s8,
    output logic                                       fit_surf_valid,
    output surf_result_t                               fit_surf_result
);

  localparam int unsigned NUM_W = FILT_W + 2;
  localparam int unsigned DEN_HALF_W = FILT_W + 2;
  localparam int unsigned POS_SUM_W = POS_W + 2;
  localparam int unsigned FRAC_SUM_W = FRAC_W + 1;
  localparam logic [GATE_BIN_W-1:0] LAST_BIN = GATE_BIN_W'(GATE_SAMPLES - 1);
  localparam logic signed [POS_SUM_W-1:0] POS_MAX = POS_SUM_W'((1 << POS_W) - 1);

  typedef struct packed {
    logic                         found;
    logic [GATE_BIN_W-1:0]        bin;
    logic                         inner;
    logic                         edge_hit;
    logic signed [NUM_W-1:0]      num;
    logic signed [DEN_HALF_W-1:0] den_half;
    logic signed [POS_SUM_W-1:0]  base;
    logic [FILT_W-1:0]            amp;
    logic [WIDTH_W-1:0]           width;
    logic                         clipped;
  } fit_terms_t;

  typedef struct packed {
    logic                      use_fit;
    logic                      negative;
    logic [DIV_DIVIDEND_W-1:0] dividend;
    logic [DIV_DIVISOR_W-1:0]  divisor;
  } fit_operands_t;

  if (GREEN_FRAC_LIMIT != (1 << DIV_QUOTIENT_W) - 1) begin : g_bad_green_limit
    $error("slr_surf_fit: the green fraction limit is the divider's saturation");
  end

  // fit_valid_q[0] is stage 9, each lane issues one cycle after the one before
  logic          [       NUM_LANES:0]            fit_valid_q;
  fit_terms_t    [     NUM_LANES-1:0]            terms_next;
  fit_terms_t    [     NUM_LANES-1:0]            terms_s9;
  fit_operands_t [     NUM_LANES-1:0]            operands_q;
  fit_operands_t [     NUM_LANES-1:0]            operands_next;

  logic                                          div_in_valid;
  logic          [DIV_DIVIDEND_W-1:0]            div_in_dividend;
  logic          [ DIV_DIVISOR_W-1:0]            div_in_divisor;
  logic          [    LANE_IDX_W-1:0]            div_in_tag;
  logic                                          div_out_valid;
  logic          [DIV_QUOTIENT_W-1:0]            div_out_quotient;
  logic          [    LANE_IDX_W-1:0]            div_out_tag;

  logic          [DIV_QUOTIENT_W-1:0]            frac_magnitude   [NUM_LANES];
  logic signed   [    FRAC_SUM_W-1:0]            frac             [NUM_LANES];
  logic signed   [     POS_SUM_W-1:0]            pos_sum          [NUM_LANES];
  logic          [     NUM_LANES-1:0][POS_W-1:0] pos;
  surf_lane_t    [     NUM_LANES-1:0]            lane_result;
  surf_result_t                                  result_q;
  logic                                          result_valid_q;

  // --------------------------------------------------------------------------
  // Stage 9: fit terms
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_valid_q <= '0;
    end else begin
      fit_valid_q <= {fit_valid_q[NUM_LANES-1:0], lane_fit_valid_s8};
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_terms
    localparam logic [GATE_BIN_W-1:0] EDGE_LOW = GATE_BIN_W'(EDGE_LOW_BIN);
    localparam logic [GATE_BIN_W-1:0] EDGE_HIGH = GATE_BIN_W'(GATE_SAMPLES - NIR_EDGE_HIGH_GAP);
    localparam logic [GATE_BIN_W:0] TAIL_LAST = (GATE_BIN_W + 1)'(EDGE_LAST_BIN);

    surf_peak_t peak;
    logic signed [NUM_W-1:0] tail_term;
    logic high_edge;

    assign peak = lane_fit_peak_s8[lane];

    // Green tail correction
    if (lane == LANE_GREEN) begin : g_tail
      assign tail_term = NUM_W'(signed'(peak.tail_scaled) >>> TAIL_SHIFT);
      assign high_edge = {1'b0, peak.bin} + (GATE_BIN_W + 1)'(surf_fit_distance) > TAIL_LAST
                         || peak.bin > EDGE_HIGH;
    end else begin : g_no_tail
      logic unused_tail;
      assign unused_tail = ^peak.tail_scaled;
      assign tail_term   = '0;
      assign high_edge   = peak.bin > EDGE_HIGH;
    end

    assign terms_next[lane].found = peak.found;
    assign terms_next[lane].bin = peak.bin;
    assign terms_next[lane].inner = peak.bin != '0 && peak.bin != LAST_BIN;
    assign terms_next[lane].edge_hit = peak.start == '0 || peak.bin < EDGE_LOW || high_edge;
    assign terms_next[lane].num = NUM_W'(peak.right) - NUM_W'(peak.left) - tail_term;
    assign terms_next[lane].den_half = (DEN_HALF_W'(peak.peak) <<< 1) - DEN_HALF_W'(peak.left)
                                       - DEN_HALF_W'(peak.right);
    assign terms_next[lane].base     = signed'(POS_SUM_W'({peak.bin, FRAC_W'(0)}))
                                       + POS_SUM_W'(signed'(surf_fit_offset[lane]));
    assign terms_next[lane].amp = peak.peak;
    assign terms_next[lane].width = peak.width;
    assign terms_next[lane].clipped = peak.clipped;
  end

  always_ff @(posedge clk) begin
    if (lane_fit_valid_s8) begin
      terms_s9 <= terms_next;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 10: divider operands, one lane after the other
  // --------------------------------------------------------------------------

  // A lane without a fit divides 0 by 0, so the divider never sees a stale
  // operand, and its quotient is discarded.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      operands_next[lane].use_fit  = terms_s9[lane].found && terms_s9[lane].inner
                                     && terms_s9[lane].den_half > 0;
      operands_next[lane].negative = terms_s9[lane].num < 0;
      operands_next[lane].dividend = '0;
      operands_next[lane].divisor = '0;
      if (operands_next[lane].use_fit) begin
        operands_next[lane].dividend = {
          (FILT_W + 1)'(operands_next[lane].negative ? -terms_s9[lane].num : terms_s9[lane].num),
          FRAC_W'(0)
        };
        operands_next[lane].divisor = {terms_s9[lane].den_half[DEN_HALF_W-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (fit_valid_q[lane]) begin
        operands_q[lane] <= operands_next[lane];
      end
    end
  end

  always_comb begin
    div_in_valid    = 1'b0;
    div_in_tag      = '0;
    div_in_dividend = operands_q[0].dividend;
    div_in_divisor  = operands_q[0].divisor;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (fit_valid_q[lane+1]) begin
        div_in_valid    = 1'b1;
        div_in_tag      = LANE_IDX_W'(lane);
        div_in_dividend = operands_q[lane].dividend;
        div_in_divisor  = operands_q[lane].divisor;
      end
    end
  end

  slr_div #(
      .DIVIDEND_W(DIV_DIVIDEND_W),
      .DIVISOR_W (DIV_DIVISOR_W),
      .QUOTIENT_W(DIV_QUOTIENT_W),
      .TAG_W     (LANE_IDX_W)
  ) u_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (div_in_valid),
      .in_dividend (div_in_dividend),
      .in_divisor  (div_in_divisor),
      .in_tag      (div_in_tag),
      .out_valid   (div_out_valid),
      .out_quotient(div_out_quotient),
      .out_tag     (div_out_tag)
  );

  // --------------------------------------------------------------------------
  // Fraction, position and lane result
  // --------------------------------------------------------------------------

  // The green lane takes the quotient up to the divider's saturation
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      frac_magnitude[lane] = div_out_quotient;
      if (lane != LANE_GREEN && div_out_quotient > DIV_QUOTIENT_W'(FRAC_LIMIT)) begin
        frac_magnitude[lane] = DIV_QUOTIENT_W'(FRAC_LIMIT);
      end
      frac[lane] = '0;
      if (operands_q[lane].use_fit) begin
        frac[lane] = operands_q[lane].negative ? -signed'(FRAC_SUM_W'(frac_magnitude[lane]))
                                               : signed'(FRAC_SUM_W'(frac_magnitude[lane]));
      end
      pos_sum[lane] = terms_s9[lane].base + POS_SUM_W'(frac[lane]);
      if (pos_sum[lane] < 0) begin
        pos[lane] = '0;
      end else if (pos_sum[lane] > POS_MAX) begin
        pos[lane] = POS_W'(POS_MAX);
      end else begin
        pos[lane] = POS_W'(pos_sum[lane]);
      end
    end
  end

  // Lanes without a surface report all fields 0
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_result[lane] = '0;
      if (terms_s9[lane].found) begin
        lane_result[lane].found    = 1'b1;
        lane_result[lane].bin      = BIN_W'(terms_s9[lane].bin);
        lane_result[lane].frac     = frac[lane];
        lane_result[lane].pos      = pos[lane];
        lane_result[lane].amp      = terms_s9[lane].amp;
        lane_result[lane].width    = terms_s9[lane].width;
        lane_result[lane].clipped  = terms_s9[lane].clipped;
        lane_result[lane].edge_hit = terms_s9[lane].edge_hit;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (div_out_valid && div_out_tag == LANE_IDX_W'(lane)) begin
        result_q.lane[lane] <= lane_result[lane];
      end
    end
    if (div_out_valid && div_out_tag == LANE_IDX_W'(NUM_LANES - 1)) begin
      result_q.use_nir <= terms_s9[LANE_NIR].found;
    end
  end

  // The result is complete when the last lane leaves the divider
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= div_out_valid && div_out_tag == LANE_IDX_W'(NUM_LANES - 1);
    end
  end

  assign fit_surf_valid  = result_valid_q;
  assign fit_surf_result = result_q;

endmodule
