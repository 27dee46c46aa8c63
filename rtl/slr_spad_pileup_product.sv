// ============================================================================
// slr_spad_pileup_product.sv : rounded product of log difference and scale
// ============================================================================

module slr_spad_pileup_product
  import slr_spad_pkg::*;
#(
    localparam int DIFF_W  = LOG_FRAC + 4,
    localparam int SCALE_W = $bits(LN2_Q24) + SHOTS_W,
    localparam int LATENCY = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [ DIFF_W-1:0] in_diff,
    input  logic [SCALE_W-1:0] in_scale,
    output logic [ CORR_W-1:0] out_value
);

  // verilog_format: off
  localparam int SLICE_W   = 4;
  localparam int SLICES    = DIFF_W / SLICE_W;
  localparam int PART_W    = SCALE_W + SLICE_W;
  localparam int PAIR_W    = SCALE_W + 2 * SLICE_W;
  localparam int QUAD_W    = SCALE_W + 4 * SLICE_W;
  localparam int TOTAL_W   = SCALE_W + 8 * SLICE_W + 1;
  // The result is the product plus 2^31, shifted down by 32.
  localparam int ROUND_BIT = 31;
  localparam int RESULT_SHIFT = 32;
  // verilog_format: on

  if (SLICES != 7) begin : g_bad_slices
    $error("slr_spad_pileup_product: the adder tree is laid out for seven slices");
  end

  logic [LATENCY-2:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-3:0], in_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: partial products of 4-bit slices
  // --------------------------------------------------------------------------

  logic [SLICES-1:0][PART_W-1:0] part_q1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int k = 0; k < SLICES; k++) begin
        part_q1[k] <= PART_W'(in_diff[k*SLICE_W+:SLICE_W]) * PART_W'(in_scale);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: pairs of slices
  // --------------------------------------------------------------------------

  // Slice 6 sits at bit 24, so the rounding constant enters it as 2^7.
  logic [3:0][PAIR_W-1:0] pair_q2;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      pair_q2[0] <= PAIR_W'(part_q1[0]) + (PAIR_W'(part_q1[1]) << SLICE_W);
      pair_q2[1] <= PAIR_W'(part_q1[2]) + (PAIR_W'(part_q1[3]) << SLICE_W);
      pair_q2[2] <= PAIR_W'(part_q1[4]) + (PAIR_W'(part_q1[5]) << SLICE_W);
      pair_q2[3] <= PAIR_W'(part_q1[6]) + PAIR_W'(2 ** (ROUND_BIT - 6 * SLICE_W));
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: quads of slices
  // --------------------------------------------------------------------------

  logic [1:0][QUAD_W-1:0] quad_q3;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      quad_q3[0] <= QUAD_W'(pair_q2[0]) + (QUAD_W'(pair_q2[1]) << (2 * SLICE_W));
      quad_q3[1] <= QUAD_W'(pair_q2[2]) + (QUAD_W'(pair_q2[3]) << (2 * SLICE_W));
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: total and rounding shift
  // --------------------------------------------------------------------------

  // The bits below 2^32 only carry into the result
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TOTAL_W-1:0] total;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ CORR_W-1:0] value_q4;

  assign total = TOTAL_W'(quad_q3[0]) + (TOTAL_W'(quad_q3[1]) << (4 * SLICE_W));

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      value_q4 <= CORR_W'(total >> RESULT_SHIFT);
    end
  end

  // Output port
  assign out_value = value_q4;

endmodule
