// ============================================================================
// slr_range_depth.sv : path length, depth and horizontal offset
// ============================================================================

module slr_range_depth
  import slr_pkg::*;
  import slr_range_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  bottom_range_valid,
    // Only the found bit and the water path are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bottom_result_t                        bottom_range_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [         INDEX_W-1:0] range_depth_index,
    input  logic           [CONSTANT_QUOTIENT_W-1:0] snell_depth_quotient,
    input  logic           [           REM_W-1:0] snell_depth_remainder,
    input  logic           [     WATER_SIN_W-1:0] snell_depth_sin,
    input  logic           [     WATER_COS_W-1:0] snell_depth_cos,
    input  logic                                  snell_depth_negative,
    input  logic                                  nav_depth_stale,
    output logic                                  range_regs_valid,
    output range_result_t                         range_regs_result
);

  // verilog_format: off
  localparam int unsigned WATER_SLICES     = (WATER_PATH_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned QUOT_LOW_W       = 16;
  localparam int unsigned QUOT_HIGH_W      = CONSTANT_QUOTIENT_W - QUOT_LOW_W;
  localparam int unsigned REM_LOW_W        = REM_W / 2;
  localparam int unsigned REM_HIGH_W       = REM_W - REM_LOW_W;
  localparam int unsigned REM_LOW_PROD_W   = SLICE_W + REM_LOW_W;
  localparam int unsigned REM_HIGH_PROD_W  = SLICE_W + REM_HIGH_W;
  localparam int unsigned QUOT_PROD_W      = SLICE_W + QUOT_LOW_W;
  localparam int unsigned QUOT_HIGH_PROD_W = SLICE_W + QUOT_HIGH_W;
  localparam int unsigned DEPTH_SLICES     = (DEPTH_PATH_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned HORIZ_SLICES     = (HORIZ_PATH_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PRODUCT_SPLIT    = 24;
  localparam int unsigned PRODUCT_TERMS    = 2 * WATER_SLICES;
  localparam int unsigned PRODUCT_CARRY_W  = $clog2(PRODUCT_TERMS);
  localparam int unsigned PRODUCT_LOW_W    = PRODUCT_SPLIT + PRODUCT_CARRY_W;
  localparam int unsigned PRODUCT_HIGH_W   = PATH_W - PRODUCT_SPLIT;
  localparam int unsigned COS_LOW_W        = (WATER_COS_W + 1) / 2;
  localparam int unsigned COS_HIGH_W       = WATER_COS_W - COS_LOW_W;
  localparam int unsigned SIN_LOW_W        = (WATER_SIN_W + 1) / 2;
  localparam int unsigned SIN_HIGH_W       = WATER_SIN_W - SIN_LOW_W;
  localparam int unsigned DEPTH_LOW_PROD_W = SLICE_W + COS_LOW_W;
  localparam int unsigned DEPTH_HIGH_PROD_W = SLICE_W + COS_HIGH_W;
  localparam int unsigned HORIZ_LOW_PROD_W = SLICE_W + SIN_LOW_W;
  localparam int unsigned HORIZ_HIGH_PROD_W = SLICE_W + SIN_HIGH_W;
  localparam int unsigned GROUP_SLICES     = 2;
  localparam int unsigned GROUP_SHIFT      = GROUP_SLICES * SLICE_W;
  localparam int unsigned DEPTH_GROUPS     = (DEPTH_SLICES + GROUP_SLICES - 1) / GROUP_SLICES;
  localparam int unsigned HORIZ_GROUPS     = (HORIZ_SLICES + GROUP_SLICES - 1) / GROUP_SLICES;
  localparam int unsigned DEPTH_GROUP_W    = GROUP_SHIFT + WATER_COS_W;
  localparam int unsigned HORIZ_GROUP_W    = GROUP_SHIFT + WATER_SIN_W;
  localparam int unsigned DEPTH_SUM_W      = DEPTH_PATH_W + WATER_COS_W + 1;
  localparam int unsigned HORIZ_SUM_W      = HORIZ_PATH_W + WATER_SIN_W + 1;
  localparam int unsigned SUM_SPLIT        = 32;
  localparam int unsigned SUM_CARRY_W      = 2;
  localparam int unsigned SUM_LOW_W        = SUM_SPLIT + SUM_CARRY_W;
  localparam int unsigned SUM_KEEP_W       = SUM_LOW_W - ROUND_SHIFT;
  localparam int unsigned DEPTH_HIGH_W     = DEPTH_SUM_W - SUM_SPLIT;
  localparam int unsigned HORIZ_HIGH_W     = HORIZ_SUM_W - SUM_SPLIT;
  localparam int unsigned DEPTH_ROUND_W    = DEPTH_SUM_W - ROUND_SHIFT;
  localparam int unsigned HORIZ_ROUND_W    = HORIZ_SUM_W - ROUND_SHIFT;
  localparam int unsigned HORIZ_MAG_W      = MM_W - 1;
  // verilog_format: on

  // floor((x + 2^(ROUND_SHIFT-1)) / 2^ROUND_SHIFT)
  localparam logic [SUM_LOW_W-1:0] ROUND_HALF = SUM_LOW_W'(1) << (ROUND_SHIFT - 1);
  localparam logic [MM_W-1:0] DEPTH_MAX = '1;
  localparam logic [HORIZ_MAG_W-1:0] HORIZ_MAX = '1;

  // --------------------------------------------------------------------------
  // Stage 1: bottom result
  // --------------------------------------------------------------------------

  logic                    valid_s1;
  logic                    found_s1;

  // One copy of the water path for the remainder products, one for the
  // products with the low quotient bits and one for those with the high
  // quotient bits. dont_touch keeps the copies apart.
  (* dont_touch = "true" *)
  logic [WATER_PATH_W-1:0] water_rem_s1;
  (* dont_touch = "true" *)
  logic [WATER_PATH_W-1:0] water_quot_s1;
  (* dont_touch = "true" *)
  logic [WATER_PATH_W-1:0] water_high_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= bottom_range_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bottom_range_valid) begin
      found_s1      <= bottom_range_result.found;
      water_rem_s1  <= bottom_range_result.water_path;
      water_quot_s1 <= bottom_range_result.water_path;
      water_high_s1 <= bottom_range_result.water_path;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: slice products of W x r and W x q
  // --------------------------------------------------------------------------

  // r and q are each taken in a low and a high part, which keeps every
  // product short. Stage 3 has room for the extra terms.
  logic                                          valid_s2;
  logic                                          found_s2;
  logic [WATER_SLICES-1:0][         SLICE_W-1:0] rem_water;
  logic [WATER_SLICES-1:0][         SLICE_W-1:0] quot_water;
  logic [WATER_SLICES-1:0][         SLICE_W-1:0] high_water;
  logic [WATER_SLICES-1:0][  REM_LOW_PROD_W-1:0] rem_low_s2;
  logic [WATER_SLICES-1:0][ REM_HIGH_PROD_W-1:0] rem_high_s2;
  logic [WATER_SLICES-1:0][     QUOT_PROD_W-1:0] quot_prod_s2;
  logic [WATER_SLICES-1:0][QUOT_HIGH_PROD_W-1:0] quot_high_s2;

  assign rem_water  = (WATER_SLICES * SLICE_W)'(water_rem_s1);
  assign quot_water = (WATER_SLICES * SLICE_W)'(water_quot_s1);
  assign high_water = (WATER_SLICES * SLICE_W)'(water_high_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      found_s2 <= found_s1;
      for (int slice = 0; slice < WATER_SLICES; slice++) begin
        rem_low_s2[slice] <= rem_water[slice] * snell_depth_remainder[REM_LOW_W-1:0];
        rem_high_s2[slice] <= rem_water[slice] * snell_depth_remainder[REM_W-1:REM_LOW_W];
        quot_prod_s2[slice] <= quot_water[slice] * snell_depth_quotient[QUOT_LOW_W-1:0];
        quot_high_s2[slice] <= high_water[slice]
                               * snell_depth_quotient[CONSTANT_QUOTIENT_W-1:QUOT_LOW_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: split sums, and floor(W x r / n) issued
  // --------------------------------------------------------------------------

  // W x q is summed in a low and a high part, which are joined and held
  // from the cycle after stage 3 to the divider output. The unit holds one
  // gate.
  logic                       valid_s3;
  logic                       found_s3;
  logic [PATH_DIVIDEND_W-1:0] dividend;
  logic [  PRODUCT_LOW_W-1:0] product_low;
  logic [ PRODUCT_HIGH_W-1:0] product_high;
  logic [PATH_DIVIDEND_W-1:0] dividend_s3;
  logic [  PRODUCT_LOW_W-1:0] product_low_s3;
  logic [ PRODUCT_HIGH_W-1:0] product_high_s3;

  always_comb begin
    logic [PATH_PRODUCT_W-1:0] term[PRODUCT_TERMS];

    dividend = '0;
    for (int slice = 0; slice < WATER_SLICES; slice++) begin
      dividend = dividend + (PATH_DIVIDEND_W'(rem_low_s2[slice]) << (slice * SLICE_W))
               + (PATH_DIVIDEND_W'(rem_high_s2[slice]) << (slice * SLICE_W + REM_LOW_W));
      term[2*slice]   = PATH_PRODUCT_W'(quot_prod_s2[slice]) << (slice * SLICE_W);
      term[2*slice+1] = PATH_PRODUCT_W'(quot_high_s2[slice]) << (slice * SLICE_W + QUOT_LOW_W);
    end

    product_low  = '0;
    product_high = '0;
    for (int index = 0; index < PRODUCT_TERMS; index++) begin
      product_low  = product_low + PRODUCT_LOW_W'(term[index][PRODUCT_SPLIT-1:0]);
      product_high = product_high + PRODUCT_HIGH_W'(term[index][PATH_PRODUCT_W-1:PRODUCT_SPLIT]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      found_s3        <= found_s2;
      dividend_s3     <= dividend;
      product_low_s3  <= product_low;
      product_high_s3 <= product_high;
    end
  end

  // The high part is kept with and without the carry of the quotient add
  logic [ PRODUCT_SPLIT-1:0] product_low_q;
  logic [PRODUCT_HIGH_W-1:0] product_high_q;
  logic [PRODUCT_HIGH_W-1:0] product_high_carry_q;
  logic [PRODUCT_HIGH_W-1:0] product_high_joined;

  assign product_high_joined = product_high_s3
                             + PRODUCT_HIGH_W'(product_low_s3[PRODUCT_LOW_W-1:PRODUCT_SPLIT]);

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      product_low_q        <= product_low_s3[PRODUCT_SPLIT-1:0];
      product_high_q       <= product_high_joined;
      product_high_carry_q <= product_high_joined + 1'b1;
    end
  end

  logic                       div_out_valid;
  logic [PATH_QUOTIENT_W-1:0] div_out_quotient;
  logic                       div_out_found;

  slr_div #(
      .DIVIDEND_W(PATH_DIVIDEND_W),
      .DIVISOR_W (INDEX_W),
      .QUOTIENT_W(PATH_QUOTIENT_W),
      .TAG_W     (1)
  ) u_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_s3),
      .in_dividend (dividend_s3),
      .in_divisor  (range_depth_index),
      .in_tag      (found_s3),
      .out_valid   (div_out_valid),
      .out_quotient(div_out_quotient),
      .out_tag     (div_out_found)
  );

  // --------------------------------------------------------------------------
  // Stage 4: path length P, Q.8 mm
  // --------------------------------------------------------------------------

  logic                     valid_s4;
  logic                     found_s4;
  logic [PRODUCT_SPLIT:0]   path_low;
  logic [       PATH_W-1:0] path_s4;

  assign path_low = (PRODUCT_SPLIT + 1)'(product_low_q) + (PRODUCT_SPLIT + 1)'(div_out_quotient);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= div_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (div_out_valid) begin
      found_s4 <= div_out_found;
      path_s4  <= {
        path_low[PRODUCT_SPLIT] ? product_high_carry_q : product_high_q,
        path_low[PRODUCT_SPLIT-1:0]
      };
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: path held, cosine and sine taken
  // --------------------------------------------------------------------------

  logic                                     valid_s5;
  logic                                     found_s5;
  logic [DEPTH_SLICES-1:0][    SLICE_W-1:0] depth_path_s5;
  logic [HORIZ_SLICES-1:0][    SLICE_W-1:0] horiz_path_s5;

  // One copy of the cosine and the sine per slice product, so a bit of
  // either drives one multiplier. dont_touch keeps the copies apart.
  (* dont_touch = "true" *)
  logic [DEPTH_SLICES-1:0][WATER_COS_W-1:0] cos_s5;
  (* dont_touch = "true" *)
  logic [HORIZ_SLICES-1:0][WATER_SIN_W-1:0] sin_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      found_s5 <= found_s4;
      depth_path_s5 <= (path_s4[PATH_W-1:DEPTH_PATH_W] != '0)
                       ? (DEPTH_SLICES * SLICE_W)'({DEPTH_PATH_W{1'b1}})
                       : (DEPTH_SLICES * SLICE_W)'(path_s4[DEPTH_PATH_W-1:0]);
      horiz_path_s5 <= (path_s4[PATH_W-1:HORIZ_PATH_W] != '0)
                       ? (HORIZ_SLICES * SLICE_W)'({HORIZ_PATH_W{1'b1}})
                       : (HORIZ_SLICES * SLICE_W)'(path_s4[HORIZ_PATH_W-1:0]);
      for (int slice = 0; slice < DEPTH_SLICES; slice++) begin
        cos_s5[slice] <= snell_depth_cos;
      end
      for (int slice = 0; slice < HORIZ_SLICES; slice++) begin
        sin_s5[slice] <= snell_depth_sin;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 6: slice products of P with each half of the cosine and sine
  // --------------------------------------------------------------------------

  logic                                           valid_s6;
  logic                                           found_s6;
  logic [DEPTH_SLICES-1:0][ DEPTH_LOW_PROD_W-1:0] depth_low_s6;
  logic [DEPTH_SLICES-1:0][DEPTH_HIGH_PROD_W-1:0] depth_high_s6;
  logic [HORIZ_SLICES-1:0][ HORIZ_LOW_PROD_W-1:0] horiz_low_s6;
  logic [HORIZ_SLICES-1:0][HORIZ_HIGH_PROD_W-1:0] horiz_high_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      found_s6 <= found_s5;
      for (int slice = 0; slice < DEPTH_SLICES; slice++) begin
        depth_low_s6[slice]  <= depth_path_s5[slice] * cos_s5[slice][COS_LOW_W-1:0];
        depth_high_s6[slice] <= depth_path_s5[slice] * cos_s5[slice][WATER_COS_W-1:COS_LOW_W];
      end
      for (int slice = 0; slice < HORIZ_SLICES; slice++) begin
        horiz_low_s6[slice]  <= horiz_path_s5[slice] * sin_s5[slice][SIN_LOW_W-1:0];
        horiz_high_s6[slice] <= horiz_path_s5[slice] * sin_s5[slice][WATER_SIN_W-1:SIN_LOW_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 7: products summed in groups of two slices
  // --------------------------------------------------------------------------

  logic                                        valid_s7;
  logic                                        found_s7;
  logic [DEPTH_GROUPS-1:0][DEPTH_GROUP_W-1:0] depth_group;
  logic [HORIZ_GROUPS-1:0][HORIZ_GROUP_W-1:0] horiz_group;
  logic [DEPTH_GROUPS-1:0][DEPTH_GROUP_W-1:0] depth_group_s7;
  logic [HORIZ_GROUPS-1:0][HORIZ_GROUP_W-1:0] horiz_group_s7;

  always_comb begin
    depth_group = '0;
    for (int slice = 0; slice < DEPTH_SLICES; slice++) begin
      depth_group[slice/GROUP_SLICES] = depth_group[slice/GROUP_SLICES]
          + (DEPTH_GROUP_W'(depth_low_s6[slice]) << ((slice % GROUP_SLICES) * SLICE_W))
          + (DEPTH_GROUP_W'(depth_high_s6[slice]) << ((slice % GROUP_SLICES) * SLICE_W + COS_LOW_W));
    end
    horiz_group = '0;
    for (int slice = 0; slice < HORIZ_SLICES; slice++) begin
      horiz_group[slice/GROUP_SLICES] = horiz_group[slice/GROUP_SLICES]
          + (HORIZ_GROUP_W'(horiz_low_s6[slice]) << ((slice % GROUP_SLICES) * SLICE_W))
          + (HORIZ_GROUP_W'(horiz_high_s6[slice]) << ((slice % GROUP_SLICES) * SLICE_W + SIN_LOW_W));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      found_s7       <= found_s6;
      depth_group_s7 <= depth_group;
      horiz_group_s7 <= horiz_group;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 8: group sums with the rounding half, split at bit SUM_SPLIT
  // --------------------------------------------------------------------------

  // The low part keeps its carries and the bits above the rounding shift.
  // Sign and stale flag are taken with valid_s8, where the range checker
  // tests that the nav match is done.
  logic                    valid_s8;
  logic                    found_s8;
  logic                    negative_s8;
  logic                    stale_s8;
  // The bits below the rounding shift are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   SUM_LOW_W-1:0] depth_low;
  logic [   SUM_LOW_W-1:0] horiz_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DEPTH_HIGH_W-1:0] depth_high;
  logic [HORIZ_HIGH_W-1:0] horiz_high;
  logic [  SUM_KEEP_W-1:0] depth_low_s8;
  logic [  SUM_KEEP_W-1:0] horiz_low_s8;
  logic [DEPTH_HIGH_W-1:0] depth_high_s8;
  logic [HORIZ_HIGH_W-1:0] horiz_high_s8;

  always_comb begin
    logic [DEPTH_SUM_W-1:0] depth_term;
    logic [HORIZ_SUM_W-1:0] horiz_term;

    depth_low  = ROUND_HALF;
    depth_high = '0;
    for (int group = 0; group < DEPTH_GROUPS; group++) begin
      depth_term = DEPTH_SUM_W'(depth_group_s7[group]) << (group * GROUP_SHIFT);
      depth_low  = depth_low + SUM_LOW_W'(depth_term[SUM_SPLIT-1:0]);
      depth_high = depth_high + depth_term[DEPTH_SUM_W-1:SUM_SPLIT];
    end
    horiz_low  = ROUND_HALF;
    horiz_high = '0;
    for (int group = 0; group < HORIZ_GROUPS; group++) begin
      horiz_term = HORIZ_SUM_W'(horiz_group_s7[group]) << (group * GROUP_SHIFT);
      horiz_low  = horiz_low + SUM_LOW_W'(horiz_term[SUM_SPLIT-1:0]);
      horiz_high = horiz_high + horiz_term[HORIZ_SUM_W-1:SUM_SPLIT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s8 <= 1'b0;
    end else begin
      valid_s8 <= valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      found_s8      <= found_s7;
      negative_s8   <= snell_depth_negative;
      stale_s8      <= nav_depth_stale;
      depth_low_s8  <= depth_low[SUM_LOW_W-1:ROUND_SHIFT];
      horiz_low_s8  <= horiz_low[SUM_LOW_W-1:ROUND_SHIFT];
      depth_high_s8 <= depth_high;
      horiz_high_s8 <= horiz_high;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 9: parts joined, rounded and saturated
  // --------------------------------------------------------------------------

  logic                     valid_s9;
  logic                     found_s9;
  logic                     negative_s9;
  logic                     stale_s9;
  logic [DEPTH_ROUND_W-1:0] depth_round;
  logic [HORIZ_ROUND_W-1:0] horiz_round;
  logic [         MM_W-1:0] depth_s9;
  logic [  HORIZ_MAG_W-1:0] horiz_magnitude_s9;

  assign depth_round = {depth_high_s8, (SUM_SPLIT - ROUND_SHIFT)'(0)}
                     + DEPTH_ROUND_W'(depth_low_s8);
  assign horiz_round = {horiz_high_s8, (SUM_SPLIT - ROUND_SHIFT)'(0)}
                     + HORIZ_ROUND_W'(horiz_low_s8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
    end else begin
      valid_s9 <= valid_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      found_s9           <= found_s8;
      negative_s9        <= negative_s8;
      stale_s9           <= stale_s8;
      depth_s9           <= (depth_round[DEPTH_ROUND_W-1:MM_W] != '0) ? DEPTH_MAX
                            : depth_round[MM_W-1:0];
      horiz_magnitude_s9 <= (horiz_round[HORIZ_ROUND_W-1:HORIZ_MAG_W] != '0) ? HORIZ_MAX
                            : horiz_round[HORIZ_MAG_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  logic signed [MM_W-1:0] horiz_signed;

  assign horiz_signed = negative_s9 ? -signed'(MM_W'(horiz_magnitude_s9))
                                    : signed'(MM_W'(horiz_magnitude_s9));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_regs_valid <= 1'b0;
    end else begin
      range_regs_valid <= valid_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      range_regs_result.nav_stale <= stale_s9;
      range_regs_result.depth_mm  <= found_s9 ? depth_s9 : '0;
      range_regs_result.horiz_mm  <= found_s9 ? horiz_signed : '0;
    end
  end

endmodule
