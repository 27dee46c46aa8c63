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
    input  logic           [SNELL_QUOTIENT_W-1:0] snell_depth_quotient,
    input  logic           [           REM_W-1:0] snell_depth_remainder,
    input  logic           [     WATER_SIN_W-1:0] snell_depth_sin,
    input  logic           [     WATER_COS_W-1:0] snell_depth_cos,
    input  logic                                  snell_depth_negative,
    input  logic                                  nav_depth_stale,
    output logic                                  range_regs_valid,
    output range_result_t                         range_regs_result
);

  // verilog_format: off
  localparam int unsigned WATER_HIGH_W     = WATER_PATH_W - PART_W;
  localparam int unsigned QUOT_HIGH_W      = SNELL_QUOTIENT_W - PART_W;
  localparam int unsigned QUOT_SUM_W       = PATH_PRODUCT_W - PART_W;
  localparam int unsigned DEPTH_PART_W     = PART_W + WATER_COS_W;
  localparam int unsigned DEPTH_SUM_W      = DEPTH_PART_W + 1;
  localparam int unsigned HORIZ_PART_W     = PART_W + WATER_SIN_W;
  localparam int unsigned HORIZ_TOP_W      = HORIZ_PATH_W - 2 * PART_W;
  localparam int unsigned HORIZ_TOP_PART_W = HORIZ_TOP_W + WATER_SIN_W;
  localparam int unsigned HORIZ_SUM_W      = HORIZ_PART_W + 1;
  localparam int unsigned HORIZ_HIGH_W     = HORIZ_TOP_PART_W + 1;
  localparam int unsigned HORIZ_MAG_W      = MM_W - 1;
  // verilog_format: on

  // floor((x + 2^(ROUND_SHIFT-1)) / 2^ROUND_SHIFT) taken on x / 2^PART_W,
  // whose dropped low bits cannot carry into the result
  localparam int unsigned SUM_SHIFT = ROUND_SHIFT - PART_W;
  localparam logic [DEPTH_SUM_W-1:0] DEPTH_HALF = DEPTH_SUM_W'(1) << (SUM_SHIFT - 1);
  localparam logic [HORIZ_SUM_W-1:0] HORIZ_HALF = HORIZ_SUM_W'(1) << (SUM_SHIFT - 1);
  localparam logic [MM_W-1:0] DEPTH_MAX = '1;
  localparam logic [HORIZ_MAG_W-1:0] HORIZ_MAX = '1;

  // --------------------------------------------------------------------------
  // Stage 1: bottom result
  // --------------------------------------------------------------------------

  logic                    valid_s1;
  logic                    found_s1;
  logic [WATER_PATH_W-1:0] water_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= bottom_range_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bottom_range_valid) begin
      found_s1 <= bottom_range_result.found;
      water_s1 <= bottom_range_result.water_path;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: partial products of W x r and W x q
  // --------------------------------------------------------------------------

  logic                                     valid_s2;
  logic                                     found_s2;
  logic [                       PART_W-1:0] water_low;
  logic [                 WATER_HIGH_W-1:0] water_high;
  logic [                 PART_W+REM_W-1:0] rem_low_s2;
  logic [           WATER_HIGH_W+REM_W-1:0] rem_high_s2;
  logic [                     2*PART_W-1:0] quot_low_s2;
  logic [           PART_W+QUOT_HIGH_W-1:0] quot_mid_s2;
  logic [WATER_HIGH_W+SNELL_QUOTIENT_W-1:0] quot_high_s2;

  assign water_low  = water_s1[PART_W-1:0];
  assign water_high = water_s1[WATER_PATH_W-1:PART_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      found_s2     <= found_s1;
      rem_low_s2   <= water_low * snell_depth_remainder;
      rem_high_s2  <= water_high * snell_depth_remainder;
      quot_low_s2  <= water_low * snell_depth_quotient[PART_W-1:0];
      quot_mid_s2  <= water_low * snell_depth_quotient[SNELL_QUOTIENT_W-1:PART_W];
      quot_high_s2 <= water_high * snell_depth_quotient;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: sums, and floor(W x r / n) issued
  // --------------------------------------------------------------------------

  // W x q is held from here to the divider output; the unit holds one gate
  logic                       valid_s3;
  logic                       found_s3;
  logic [PATH_DIVIDEND_W-1:0] dividend_s3;
  logic [ PATH_PRODUCT_W-1:0] product_q;
  logic [     QUOT_SUM_W-1:0] quot_sum;

  assign quot_sum = QUOT_SUM_W'(quot_low_s2[2*PART_W-1:PART_W]) + QUOT_SUM_W'(quot_mid_s2)
                  + QUOT_SUM_W'(quot_high_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      found_s3    <= found_s2;
      dividend_s3 <= PATH_DIVIDEND_W'(rem_low_s2) + {rem_high_s2, PART_W'(0)};
      product_q   <= {quot_sum, quot_low_s2[PART_W-1:0]};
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

  logic              valid_s4;
  logic              found_s4;
  logic [PATH_W-1:0] path_s4;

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
      path_s4  <= PATH_W'(product_q) + PATH_W'(div_out_quotient);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: path held and multiplied by the cosine and the sine
  // --------------------------------------------------------------------------

  logic                           valid_s5;
  logic                           found_s5;
  logic [       DEPTH_PATH_W-1:0] depth_path;
  logic [       HORIZ_PATH_W-1:0] horiz_path;
  // The low bits of the low products lie below the rounding point
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       DEPTH_PART_W-1:0] depth_low;
  logic [       HORIZ_PART_W-1:0] horiz_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       DEPTH_PART_W-1:0] depth_high_s5;
  logic [DEPTH_PART_W-PART_W-1:0] depth_low_s5;
  logic [HORIZ_PART_W-PART_W-1:0] horiz_low_s5;
  logic [       HORIZ_PART_W-1:0] horiz_mid_s5;
  logic [   HORIZ_TOP_PART_W-1:0] horiz_top_s5;

  assign depth_path = (path_s4[PATH_W-1:DEPTH_PATH_W] != '0) ? '1 : path_s4[DEPTH_PATH_W-1:0];
  assign horiz_path = (path_s4[PATH_W-1:HORIZ_PATH_W] != '0) ? '1 : path_s4[HORIZ_PATH_W-1:0];

  // Only the bits above PART_W of the low products reach the sums
  assign depth_low  = depth_path[PART_W-1:0] * snell_depth_cos;
  assign horiz_low  = horiz_path[PART_W-1:0] * snell_depth_sin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      found_s5      <= found_s4;
      depth_high_s5 <= depth_path[2*PART_W-1:PART_W] * snell_depth_cos;
      depth_low_s5  <= depth_low[DEPTH_PART_W-1:PART_W];
      horiz_low_s5  <= horiz_low[HORIZ_PART_W-1:PART_W];
      horiz_mid_s5  <= horiz_path[2*PART_W-1:PART_W] * snell_depth_sin;
      horiz_top_s5  <= horiz_path[HORIZ_PATH_W-1:2*PART_W] * snell_depth_sin;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 6: product sums with the rounding half
  // --------------------------------------------------------------------------

  logic                             valid_s6;
  logic                             found_s6;
  // The bits below the rounding shift are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          DEPTH_SUM_W-1:0] depth_sum;
  logic [          HORIZ_SUM_W-1:0] horiz_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DEPTH_SUM_W-SUM_SHIFT-1:0] depth_sum_s6;
  logic [HORIZ_SUM_W-SUM_SHIFT-1:0] horiz_sum_s6;
  logic [     HORIZ_TOP_PART_W-1:0] horiz_top_s6;

  assign depth_sum = DEPTH_SUM_W'(depth_high_s5) + DEPTH_SUM_W'(depth_low_s5) + DEPTH_HALF;
  assign horiz_sum = HORIZ_SUM_W'(horiz_mid_s5) + HORIZ_SUM_W'(horiz_low_s5) + HORIZ_HALF;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  // The rounding shift drops SUM_SHIFT bits
  always_ff @(posedge clk) begin
    if (valid_s5) begin
      found_s6     <= found_s5;
      depth_sum_s6 <= depth_sum[DEPTH_SUM_W-1:SUM_SHIFT];
      horiz_sum_s6 <= horiz_sum[HORIZ_SUM_W-1:SUM_SHIFT];
      horiz_top_s6 <= horiz_top_s5;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 7: depth saturation and the upper offset sum
  // --------------------------------------------------------------------------

  // horiz_sum_s6 holds the offset sum from bit SUM_SHIFT, and the top
  // product adds at bit PART_W
  localparam int unsigned HORIZ_LOW_W = PART_W - SUM_SHIFT;

  logic                    valid_s7;
  logic                    found_s7;
  logic [        MM_W-1:0] depth_s7;
  logic [HORIZ_HIGH_W-1:0] horiz_high_s7;
  logic [ HORIZ_LOW_W-1:0] horiz_low_bits_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      found_s7 <= found_s6;
      depth_s7          <= (depth_sum_s6[DEPTH_SUM_W-SUM_SHIFT-1:MM_W] != '0) ? DEPTH_MAX
                           : depth_sum_s6[MM_W-1:0];
      horiz_high_s7     <= HORIZ_HIGH_W'(horiz_top_s6)
                         + HORIZ_HIGH_W'(horiz_sum_s6[HORIZ_SUM_W-SUM_SHIFT-1:HORIZ_LOW_W]);
      horiz_low_bits_s7 <= horiz_sum_s6[HORIZ_LOW_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 8: offset saturation, sign and result
  // --------------------------------------------------------------------------

  // horiz_high_s7 holds bits PART_W and up of the offset sum
  localparam int unsigned HORIZ_KEEP_W = HORIZ_MAG_W + SUM_SHIFT - PART_W;

  logic [HORIZ_MAG_W-1:0] horiz_magnitude;
  logic signed [MM_W-1:0] horiz_signed;

  assign horiz_magnitude = (horiz_high_s7[HORIZ_HIGH_W-1:HORIZ_KEEP_W] != '0) ? HORIZ_MAX
                           : {horiz_high_s7[HORIZ_KEEP_W-1:0], horiz_low_bits_s7};
  assign horiz_signed = snell_depth_negative ? -signed'(MM_W'(horiz_magnitude))
                                             : signed'(MM_W'(horiz_magnitude));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_regs_valid <= 1'b0;
    end else begin
      range_regs_valid <= valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      range_regs_result.nav_stale <= nav_depth_stale;
      range_regs_result.depth_mm  <= found_s7 ? depth_s7 : '0;
      range_regs_result.horiz_mm  <= found_s7 ? horiz_signed : '0;
    end
  end

endmodule
