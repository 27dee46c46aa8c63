// ============================================================================
// slr_range_snell.sv : in-water sine, cosine and path constants
// ============================================================================

module slr_range_snell
  import slr_pkg::*;
  import slr_range_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  capture_range_gate_end,
    input  logic        [            INDEX_W-1:0] range_snell_index,
    input  logic                                  nav_snell_valid,
    input  logic signed [             SINE_W-1:0] nav_snell_sine,
    output logic        [CONSTANT_QUOTIENT_W-1:0] snell_depth_quotient,
    output logic        [              REM_W-1:0] snell_depth_remainder,
    output logic        [        WATER_SIN_W-1:0] snell_depth_sin,
    output logic        [        WATER_COS_W-1:0] snell_depth_cos,
    output logic                                  snell_depth_negative
);

  localparam int unsigned REM_SPLIT_W = REM_W / 2;
  localparam int unsigned SIN_LOW_W = WATER_SIN_W / 2;
  localparam int unsigned SIN_HIGH_W = WATER_SIN_W - SIN_LOW_W;
  localparam int unsigned SQUARE_W = 2 * WATER_SIN_W;
  localparam logic [REM_W-1:0] PATH_CONSTANT_LOW = REM_W'(PATH_CONSTANT);

  // --------------------------------------------------------------------------
  // Sine dividend
  // --------------------------------------------------------------------------

  // The rounded sine floor((2^26 s + n) / 2n) equals floor((2^25 s +
  // floor(n/2)) / n) for every s and n. The dividend is registered to keep
  // the magnitude and the add off the divider's overflow test.
  logic [ SINE_MAG_W-1:0] sine_magnitude;
  logic [SINE_DIVIDEND_W-1:0] sine_dividend;
  logic                   sine_issue_q;
  logic [SINE_DIVIDEND_W-1:0] sine_dividend_q;

  assign sine_magnitude = nav_snell_sine[SINE_W-1] ? SINE_MAG_W'(-nav_snell_sine)
                                                   : SINE_MAG_W'(nav_snell_sine);
  assign sine_dividend = {sine_magnitude, SINE_SHIFT'(0)}
                       + SINE_DIVIDEND_W'(range_snell_index >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sine_issue_q <= 1'b0;
    end else begin
      sine_issue_q <= nav_snell_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (nav_snell_valid) begin
      sine_dividend_q      <= sine_dividend;
      snell_depth_negative <= nav_snell_sine[SINE_W-1];
    end
  end

  // --------------------------------------------------------------------------
  // Dividers
  // --------------------------------------------------------------------------

  // The index constant issues in the end-of-gate cycle and the sine after
  // the nav match. Each has its own divider, because the constant's quotient
  // is too long for the sine to wait behind it.
  logic                           constant_out_valid;
  logic [CONSTANT_QUOTIENT_W-1:0] constant_out_quotient;
  logic                           constant_out_tag;
  logic                           sine_out_valid;
  logic [    SINE_QUOTIENT_W-1:0] sine_out_quotient;
  logic                           sine_out_tag;

  slr_div #(
      .DIVIDEND_W(PATH_CONSTANT_W),
      .DIVISOR_W (INDEX_W),
      .QUOTIENT_W(CONSTANT_QUOTIENT_W),
      .TAG_W     (1)
  ) u_constant_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (capture_range_gate_end),
      .in_dividend (PATH_CONSTANT_W'(PATH_CONSTANT)),
      .in_divisor  (range_snell_index),
      .in_tag      (1'b0),
      .out_valid   (constant_out_valid),
      .out_quotient(constant_out_quotient),
      .out_tag     (constant_out_tag)
  );

  slr_div #(
      .DIVIDEND_W(SINE_DIVIDEND_W),
      .DIVISOR_W (INDEX_W),
      .QUOTIENT_W(SINE_QUOTIENT_W),
      .TAG_W     (1)
  ) u_sine_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (sine_issue_q),
      .in_dividend (sine_dividend_q),
      .in_divisor  (range_snell_index),
      .in_tag      (1'b0),
      .out_valid   (sine_out_valid),
      .out_quotient(sine_out_quotient),
      .out_tag     (sine_out_tag)
  );

  // --------------------------------------------------------------------------
  // Path constants
  // --------------------------------------------------------------------------

  // The remainder of PATH_CONSTANT / n lies below n, so its low bits are the
  // low bits of PATH_CONSTANT less those of the product. The product is
  // taken in two halves of the quotient over two stages.
  logic                   remainder_valid_s1;
  logic [REM_W-1:0]       product_low_s1;
  logic [REM_SPLIT_W-1:0] product_high_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_valid_s1 <= 1'b0;
    end else begin
      remainder_valid_s1 <= constant_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (constant_out_valid) begin
      snell_depth_quotient <= constant_out_quotient;
      product_low_s1 <= REM_W'(constant_out_quotient[REM_SPLIT_W-1:0] * range_snell_index);
      product_high_s1 <= REM_SPLIT_W'(constant_out_quotient[REM_W-1:REM_SPLIT_W]
                                      * range_snell_index[REM_SPLIT_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (remainder_valid_s1) begin
      snell_depth_remainder <= PATH_CONSTANT_LOW - product_low_s1
                             - {product_high_s1, REM_SPLIT_W'(0)};
    end
  end

  // --------------------------------------------------------------------------
  // Sine and cosine
  // --------------------------------------------------------------------------

  logic                    sine_valid_s1;
  logic                    part_valid_s2;
  logic                    square_valid_s3;
  logic [ WATER_SIN_W-1:0] sin_s1;
  logic [  SIN_HIGH_W-1:0] sin_high;
  logic [   SIN_LOW_W-1:0] sin_low;
  logic [2*SIN_HIGH_W-1:0] high_high_s2;
  logic [ WATER_SIN_W-1:0] high_low_s2;
  logic [ 2*SIN_LOW_W-1:0] low_low_s2;
  logic [    SQUARE_W-1:0] square_s3;
  logic [  RADICAND_W-1:0] sqrt_in_radicand;
  logic                    sqrt_out_valid;
  logic [      ROOT_W-1:0] sqrt_out_root;
  logic                    sqrt_out_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sine_valid_s1   <= 1'b0;
      part_valid_s2   <= 1'b0;
      square_valid_s3 <= 1'b0;
    end else begin
      sine_valid_s1   <= sine_out_valid;
      part_valid_s2   <= sine_valid_s1;
      square_valid_s3 <= part_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (sine_out_valid) begin
      sin_s1 <= sine_out_quotient;
    end
  end

  // Square in partial products of the sine's halves, summed a stage later
  assign sin_high = sin_s1[WATER_SIN_W-1:SIN_LOW_W];
  assign sin_low  = sin_s1[SIN_LOW_W-1:0];

  always_ff @(posedge clk) begin
    if (sine_valid_s1) begin
      high_high_s2 <= sin_high * sin_high;
      high_low_s2  <= sin_high * sin_low;
      low_low_s2   <= sin_low * sin_low;
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid_s2) begin
      square_s3 <= (SQUARE_W'(high_high_s2) << (2 * SIN_LOW_W))
                 + (SQUARE_W'(high_low_s2) << (SIN_LOW_W + 1))
                 + SQUARE_W'(low_low_s2);
    end
  end

  assign sqrt_in_radicand = RADICAND_ONE - (RADICAND_W'(square_s3) << 2);

  slr_sqrt #(
      .IN_W (RADICAND_W),
      .TAG_W(1)
  ) u_sqrt (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (square_valid_s3),
      .in_radicand(sqrt_in_radicand),
      .in_tag     (1'b0),
      .out_valid  (sqrt_out_valid),
      .out_root   (sqrt_out_root),
      .out_tag    (sqrt_out_tag)
  );

  always_ff @(posedge clk) begin
    if (sine_valid_s1) begin
      snell_depth_sin <= sin_s1;
    end
  end

  // floor((root + 1) / 2), the cosine rounded to nearest
  always_ff @(posedge clk) begin
    if (sqrt_out_valid) begin
      snell_depth_cos <= sqrt_out_root[ROOT_W-1:1] + WATER_COS_W'(sqrt_out_root[0]);
    end
  end

  // --------------------------------------------------------------------------
  // Unused outputs
  // --------------------------------------------------------------------------

  logic unused_outputs;
  assign unused_outputs = &{1'b0, constant_out_tag, sine_out_tag, sqrt_out_tag};

endmodule
