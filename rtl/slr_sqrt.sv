// ============================================================================
// slr_sqrt.sv : pipelined integer square root, one root bit per stage
// ============================================================================

module slr_sqrt #(
    parameter  int IN_W    = 32,
    parameter  int TAG_W   = 1,
    localparam int OUT_W   = IN_W / 2,
    localparam int LATENCY = OUT_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [ IN_W-1:0] in_radicand,
    input  logic [TAG_W-1:0] in_tag,
    output logic             out_valid,
    output logic [OUT_W-1:0] out_root,
    output logic [TAG_W-1:0] out_tag
);

  if (IN_W < 4 || IN_W % 2 != 0 || TAG_W < 1) begin : g_bad_width
    $error("slr_sqrt: IN_W must be even and at least 4, TAG_W at least 1");
  end

  // The remainder never exceeds twice the partial root, so one bit above
  // OUT_W is enough.
  localparam int REMAINDER_W = OUT_W + 1;

  // Per-stage state
  typedef struct packed {
    logic [REMAINDER_W-1:0] remainder;
    logic [OUT_W-1:0] root;
    logic [IN_W-1:0] radicand;
    logic [TAG_W-1:0] tag;
  } stage_t;

  logic   [LATENCY-1:0] stage_valid_q;
  stage_t               stage_q       [LATENCY];
  stage_t               stage_first;

  always_comb begin
    stage_first.remainder = '0;
    stage_first.root      = '0;
    stage_first.radicand  = in_radicand;
    stage_first.tag       = in_tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[LATENCY-2:0], in_valid};
    end
  end

  // ----------------------------------------------------------------------------
  // Root bits, most significant first
  // ----------------------------------------------------------------------------

  for (genvar s = 0; s < LATENCY; s++) begin : g_stage
    stage_t                   stage_in;
    logic                     stage_valid;
    logic   [REMAINDER_W+1:0] partial;
    logic   [REMAINDER_W+1:0] trial;
    logic   [REMAINDER_W+2:0] difference;
    logic                     root_bit;
    stage_t                   stage_next;

    if (s == 0) begin : g_first
      assign stage_in    = stage_first;
      assign stage_valid = in_valid;
    end else begin : g_later
      assign stage_in    = stage_q[s-1];
      assign stage_valid = stage_valid_q[s-1];
    end

    // Trial subtract of 4r + 1
    assign partial    = {stage_in.remainder, stage_in.radicand[IN_W-1-:2]};
    assign trial      = {1'b0, stage_in.root, 2'b01};
    assign difference = {1'b0, partial} - {1'b0, trial};
    assign root_bit   = !difference[REMAINDER_W+2];

    always_comb begin
      stage_next           = stage_in;
      stage_next.remainder = root_bit ? difference[REMAINDER_W-1:0] : partial[REMAINDER_W-1:0];
      stage_next.root      = {stage_in.root[OUT_W-2:0], root_bit};
      stage_next.radicand  = {stage_in.radicand[IN_W-3:0], 2'b00};
    end

    always_ff @(posedge clk) begin
      if (stage_valid) begin
        stage_q[s] <= stage_next;
      end
    end
  end

  // Output ports
  assign out_valid = stage_valid_q[LATENCY-1];
  assign out_root  = stage_q[LATENCY-1].root;
  assign out_tag   = stage_q[LATENCY-1].tag;

endmodule
