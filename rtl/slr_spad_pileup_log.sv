// ============================================================================
// slr_spad_pileup_log.sv : pipelined base-2 logarithm by table and interpolation
// ============================================================================

module slr_spad_pileup_log
  import slr_spad_pkg::*;
#(
    localparam int X_W     = 12,
    localparam int EXP_W   = $clog2(X_W),
    localparam int LOG_W   = EXP_W + LOG_FRAC,
    localparam int LATENCY = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [  X_W-1:0] in_x,
    output logic [LOG_W-1:0] out_log
);

  // verilog_format: off
  localparam int MANT_W = X_W - 1;
  // The largest table step, T[1] - T[0], is 94,364.
  localparam int STEP_W = 17;
  // verilog_format: on

  logic [LATENCY-2:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-3:0], in_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: leading-one normalization
  // --------------------------------------------------------------------------

  // A zero input gives exponent 0 and mantissa 0, as for an input of 1.
  logic [ EXP_W-1:0] exponent;
  logic [MANT_W-1:0] mantissa;

  always_comb begin
    exponent = '0;
    for (int b = 1; b < X_W; b++) begin
      if (in_x[b]) begin
        exponent = EXP_W'(b);
      end
    end
  end

  assign mantissa = MANT_W'(in_x << (MANT_W - 32'(exponent)));

  logic [       EXP_W-1:0] exponent_q1;
  logic [ LOG_INDEX_W-1:0] index_q1;
  logic [LOG_INTERP_W-1:0] interp_q1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      exponent_q1 <= exponent;
      index_q1    <= mantissa[MANT_W-1:LOG_INTERP_W];
      interp_q1   <= mantissa[LOG_INTERP_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: table lookups at m and m + 1
  // --------------------------------------------------------------------------

  logic [LOG_FRAC:0] low_value;
  logic [LOG_FRAC:0] high_value;

  slr_spad_log_table u_table_low (
      .index({1'b0, index_q1}),
      .value(low_value)
  );

  slr_spad_log_table u_table_high (
      .index({1'b0, index_q1} + 1'b1),
      .value(high_value)
  );

  logic [       EXP_W-1:0] exponent_q2;
  logic [LOG_INTERP_W-1:0] interp_q2;
  logic [      LOG_FRAC:0] low_q2;
  logic [      LOG_FRAC:0] high_q2;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      exponent_q2 <= exponent_q1;
      interp_q2   <= interp_q1;
      low_q2      <= low_value;
      high_q2     <= high_value;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: table step
  // --------------------------------------------------------------------------

  logic [STEP_W-1:0] step;

  assign step = STEP_W'(high_q2 - low_q2);

  logic [       EXP_W-1:0] exponent_q3;
  logic [LOG_INTERP_W-1:0] interp_q3;
  logic [  LOG_FRAC-1:0]   low_q3;
  logic [      STEP_W-1:0] step_q3;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      exponent_q3 <= exponent_q2;
      interp_q3   <= interp_q2;
      low_q3      <= low_q2[LOG_FRAC-1:0];
      step_q3     <= step;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: interpolation
  // --------------------------------------------------------------------------

  // T[m] is below 2^24 for m < 256 and the interpolated value stays below
  // T[m + 1], so the fraction never carries into the exponent.
  // The low bits of the sum lie below the table's fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LOG_FRAC+LOG_INTERP_W-1:0] scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [            LOG_W-1:0]     log_q4;

  assign scaled = {low_q3, LOG_INTERP_W'(0)} + (LOG_FRAC + LOG_INTERP_W)'(step_q3 * interp_q3);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      log_q4 <= {exponent_q3, scaled[LOG_FRAC+LOG_INTERP_W-1:LOG_INTERP_W]};
    end
  end

  // Output port
  assign out_log = log_q4;

endmodule
