// ============================================================================
// slr_spad_pileup_product.sv : rounded product of log difference and scale
// ============================================================================

module slr_spad_pileup_product
  import slr_spad_pkg::*;
#(
    localparam int DIFF_W  = LOG_FRAC + 4,
    localparam int SCALE_W = $bits(LN2_Q24) + SHOTS_W,
    localparam int LATENCY = 3
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [ DIFF_W-1:0] in_diff,
    input  logic [SCALE_W-1:0] in_scale,
    output logic [ CORR_W-1:0] out_value
);

  // verilog_format: off
  // The result is the product plus 2^31, shifted down by 32.
  localparam int ROUND_BIT = 31;
  localparam int LOW_W     = 32;
  localparam int TOTAL_W   = DIFF_W + SCALE_W + 1;
  localparam int HIGH_W    = TOTAL_W - LOW_W;
  // One term per bit of the difference, and the rounding constant
  localparam int TERMS     = DIFF_W + 1;
  // verilog_format: on

  // Terms left after each level of 3:2 compressors
  function automatic int level_terms(int level);
    int count;
    count = TERMS;
    for (int k = 0; k < level; k++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int tree_levels();
    int level;
    level = 0;
    while (level_terms(level) > 2) begin
      level++;
    end
    return level;
  endfunction

  localparam int LEVELS = tree_levels();

  typedef logic [TOTAL_W-1:0] term_t;

  logic [LATENCY-2:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-3:0], in_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: partial products reduced to sum and carry
  // --------------------------------------------------------------------------

  for (genvar k = 0; k <= LEVELS; k++) begin : g_level
    localparam int COUNT = level_terms(k);
    term_t terms[COUNT];

    if (k == 0) begin : g_products
      for (genvar b = 0; b < DIFF_W; b++) begin : g_bit
        assign terms[b] = in_diff[b] ? (term_t'(in_scale) << b) : '0;
      end
      assign terms[DIFF_W] = term_t'(1) << ROUND_BIT;
    end else begin : g_compress
      localparam int INPUTS = level_terms(k - 1);
      localparam int GROUPS = INPUTS / 3;
      localparam int REST   = INPUTS % 3;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        term_t first;
        term_t second;
        term_t third;

        assign first             = g_level[k-1].terms[3*g];
        assign second            = g_level[k-1].terms[3*g+1];
        assign third             = g_level[k-1].terms[3*g+2];
        assign terms[2*g]        = first ^ second ^ third;
        assign terms[2*g+1]      = ((first & second) | (first & third) | (second & third)) << 1;
      end

      for (genvar r = 0; r < REST; r++) begin : g_rest
        assign terms[2*GROUPS+r] = g_level[k-1].terms[3*GROUPS+r];
      end
    end
  end

  term_t sum_q1;
  term_t carry_q1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sum_q1   <= g_level[LEVELS].terms[0];
      carry_q1 <= g_level[LEVELS].terms[1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: low half of the final add
  // --------------------------------------------------------------------------

  // The low half only carries into the result
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LOW_W:0] low_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign low_sum = {1'b0, sum_q1[LOW_W-1:0]} + {1'b0, carry_q1[LOW_W-1:0]};

  logic              low_carry_q2;
  logic [HIGH_W-1:0] sum_high_q2;
  logic [HIGH_W-1:0] carry_high_q2;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      low_carry_q2  <= low_sum[LOW_W];
      sum_high_q2   <= sum_q1[TOTAL_W-1:LOW_W];
      carry_high_q2 <= carry_q1[TOTAL_W-1:LOW_W];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: high half and result
  // --------------------------------------------------------------------------

  logic [HIGH_W-1:0] high_sum;
  logic [CORR_W-1:0] value_q3;

  assign high_sum = sum_high_q2 + carry_high_q2 + HIGH_W'(low_carry_q2);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      value_q3 <= CORR_W'(high_sum);
    end
  end

  // Output port
  assign out_value = value_q3;

endmodule
