// ============================================================================
// slr_div.sv : pipelined restoring unsigned divider with saturation
// ============================================================================

module slr_div #(
    parameter  int DIVIDEND_W = 32,
    parameter  int DIVISOR_W  = 16,
    parameter  int QUOTIENT_W = 16,
    parameter  int TAG_W      = 1,
    localparam int LATENCY    = QUOTIENT_W + 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic [DIVIDEND_W-1:0] in_dividend,
    input  logic [ DIVISOR_W-1:0] in_divisor,
    input  logic [     TAG_W-1:0] in_tag,
    output logic                  out_valid,
    output logic [QUOTIENT_W-1:0] out_quotient,
    output logic [     TAG_W-1:0] out_tag
);

  if (QUOTIENT_W < 2 || DIVISOR_W < 1 || TAG_W < 1) begin : g_bad_width
    $error("slr_div: QUOTIENT_W must be at least 2, DIVISOR_W and TAG_W at least 1");
  end

  // Overflow test widths
  localparam int HIGH_W = (DIVIDEND_W > QUOTIENT_W) ? DIVIDEND_W - QUOTIENT_W : 1;
  localparam int COMPARE_W = (HIGH_W > DIVISOR_W) ? HIGH_W : DIVISOR_W;

  // The bits field shifts dividend bits out and quotient bits in.
  typedef struct packed {
    logic                  overflow;
    logic [DIVISOR_W-1:0]  remainder;
    logic [QUOTIENT_W-1:0] bits;
    logic [DIVISOR_W-1:0]  divisor;
    logic [TAG_W-1:0]      tag;
  } stage_t;

  logic   [          LATENCY-1:0] stage_valid_q;
  stage_t                         stage_q           [LATENCY];

  // ----------------------------------------------------------------------------
  // Overflow test and first remainder
  // ----------------------------------------------------------------------------

  logic   [QUOTIENT_W+HIGH_W-1:0] dividend_extended;
  logic   [           HIGH_W-1:0] dividend_high;
  stage_t                         stage_first;

  assign dividend_extended = (QUOTIENT_W + HIGH_W)'(in_dividend);
  assign dividend_high     = dividend_extended[QUOTIENT_W+HIGH_W-1:QUOTIENT_W];

  // The quotient fits when the dividend bits above QUOTIENT_W are below the
  // divisor, and these bits are then the first partial remainder. A zero
  // divisor always fails the test, so it saturates like an overflow.
  always_comb begin
    stage_first.overflow  = COMPARE_W'(dividend_high) >= COMPARE_W'(in_divisor);
    stage_first.remainder = DIVISOR_W'(dividend_high);
    stage_first.bits      = dividend_extended[QUOTIENT_W-1:0];
    stage_first.divisor   = in_divisor;
    stage_first.tag       = in_tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_q[0] <= stage_first;
    end
  end

  // ----------------------------------------------------------------------------
  // Quotient bits, most significant first
  // ----------------------------------------------------------------------------

  for (genvar s = 1; s < LATENCY; s++) begin : g_stage
    logic   [  DIVISOR_W:0] partial;
    logic   [DIVISOR_W+1:0] difference;
    logic                   quotient_bit;
    stage_t                 stage_next;

    assign partial      = {stage_q[s-1].remainder, stage_q[s-1].bits[QUOTIENT_W-1]};
    assign difference   = {1'b0, partial} - {2'b00, stage_q[s-1].divisor};
    assign quotient_bit = !difference[DIVISOR_W+1];

    always_comb begin
      stage_next           = stage_q[s-1];
      stage_next.remainder = quotient_bit ? difference[DIVISOR_W-1:0] : partial[DIVISOR_W-1:0];
      stage_next.bits      = {stage_q[s-1].bits[QUOTIENT_W-2:0], quotient_bit};

      // Saturation at the last stage
      if (s == LATENCY - 1 && stage_q[s-1].overflow) begin
        stage_next.bits = '1;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid_q[s-1]) begin
        stage_q[s] <= stage_next;
      end
    end
  end

  // Output ports
  assign out_valid    = stage_valid_q[LATENCY-1];
  assign out_quotient = stage_q[LATENCY-1].bits;
  assign out_tag      = stage_q[LATENCY-1].tag;

endmodule
