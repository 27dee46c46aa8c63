// ============================================================================
// slr_range_snell.sv : in-water sine, cosine and path constants
// ============================================================================

module slr_range_snell
  import slr_pkg::*;
  import slr_range_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               capture_range_gate_end,
    input  logic        [         INDEX_W-1:0] range_snell_index,
    input  logic                               nav_snell_valid,
    input  logic signed [          SINE_W-1:0] nav_snell_sine,
    output logic        [SNELL_QUOTIENT_W-1:0] snell_depth_quotient,
    output logic        [           REM_W-1:0] snell_depth_remainder,
    output logic        [     WATER_SIN_W-1:0] snell_depth_sin,
    output logic        [     WATER_COS_W-1:0] snell_depth_cos,
    output logic                               snell_depth_negative
);

  localparam logic KIND_INDEX = 1'b0;
  localparam logic KIND_SINE = 1'b1;
  localparam logic [SNELL_QUOTIENT_W-1:0] SIN_MAX = SNELL_QUOTIENT_W'((1 << WATER_SIN_W) - 1);
  localparam logic [REM_W-1:0] PATH_SCALE_LOW = REM_W'(PATH_SCALE);

  // --------------------------------------------------------------------------
  // Sine dividend
  // --------------------------------------------------------------------------

  // The rounded sine floor((2^15 s + n) / 2n) equals floor((2^14 s +
  // floor(n/2)) / n) for every s and n, so the sine keeps the divisor n of
  // the path constant. The dividend is registered to keep the magnitude and
  // the add off the divider's overflow test.
  logic [      SINE_MAG_W-1:0] sine_magnitude;
  logic [SNELL_DIVIDEND_W-1:0] sine_dividend;
  logic                        sine_issue_q;
  logic [SNELL_DIVIDEND_W-1:0] sine_dividend_q;

  assign sine_magnitude = nav_snell_sine[SINE_W-1] ? SINE_MAG_W'(-nav_snell_sine)
                                                   : SINE_MAG_W'(nav_snell_sine);
  assign sine_dividend = {sine_magnitude, INDEX_FRAC_W'(0)}
                       + SNELL_DIVIDEND_W'(range_snell_index >> 1);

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
  // Divider issue
  // --------------------------------------------------------------------------

  // The index constant issues in the end-of-gate cycle and the sine two
  // cycles after the nav match ends, so the two never meet.
  logic                        div_in_valid;
  logic [SNELL_DIVIDEND_W-1:0] div_in_dividend;
  logic                        div_in_tag;
  logic                        div_out_valid;
  logic [SNELL_QUOTIENT_W-1:0] div_out_quotient;
  logic                        div_out_tag;

  assign div_in_valid = capture_range_gate_end || sine_issue_q;
  assign div_in_tag = sine_issue_q ? KIND_SINE : KIND_INDEX;
  assign div_in_dividend = sine_issue_q ? sine_dividend_q : SNELL_DIVIDEND_W'(PATH_SCALE);

  slr_div #(
      .DIVIDEND_W(SNELL_DIVIDEND_W),
      .DIVISOR_W (INDEX_W),
      .QUOTIENT_W(SNELL_QUOTIENT_W),
      .TAG_W     (1)
  ) u_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (div_in_valid),
      .in_dividend (div_in_dividend),
      .in_divisor  (range_snell_index),
      .in_tag      (div_in_tag),
      .out_valid   (div_out_valid),
      .out_quotient(div_out_quotient),
      .out_tag     (div_out_tag)
  );

  // --------------------------------------------------------------------------
  // Path constants
  // --------------------------------------------------------------------------

  // The remainder of PATH_SCALE / n lies below n, so its low bits are the
  // low bits of PATH_SCALE less those of the product.
  logic             index_out;
  logic             remainder_valid_s1;
  logic [REM_W-1:0] remainder_product_s1;

  assign index_out = div_out_valid && (div_out_tag == KIND_INDEX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_valid_s1 <= 1'b0;
    end else begin
      remainder_valid_s1 <= index_out;
    end
  end

  always_ff @(posedge clk) begin
    if (index_out) begin
      snell_depth_quotient <= div_out_quotient;
      remainder_product_s1 <= div_out_quotient[REM_W-1:0] * range_snell_index;
    end
  end

  always_ff @(posedge clk) begin
    if (remainder_valid_s1) begin
      snell_depth_remainder <= PATH_SCALE_LOW - remainder_product_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Sine and cosine
  // --------------------------------------------------------------------------

  logic                     sine_out;
  logic                     sine_valid_s1;
  logic                     square_valid_s2;
  logic [  WATER_SIN_W-1:0] sin_s1;
  logic [2*WATER_SIN_W-1:0] square_s2;
  logic [   RADICAND_W-1:0] sqrt_in_radicand;
  logic                     sqrt_out_valid;
  logic [       ROOT_W-1:0] sqrt_out_root;
  logic                     sqrt_out_tag;

  assign sine_out = div_out_valid && (div_out_tag == KIND_SINE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sine_valid_s1   <= 1'b0;
      square_valid_s2 <= 1'b0;
    end else begin
      sine_valid_s1   <= sine_out;
      square_valid_s2 <= sine_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (sine_out) begin
      sin_s1 <= (div_out_quotient > SIN_MAX) ? WATER_SIN_W'(SIN_MAX)
                                              : div_out_quotient[WATER_SIN_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (sine_valid_s1) begin
      square_s2 <= sin_s1 * sin_s1;
    end
  end

  assign sqrt_in_radicand = RADICAND_ONE - (RADICAND_W'(square_s2) << 2);

  slr_sqrt #(
      .IN_W (RADICAND_W),
      .TAG_W(1)
  ) u_sqrt (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (square_valid_s2),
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
  assign unused_outputs = &{1'b0, sqrt_out_tag};

endmodule
