// ============================================================================
// slr_sqrt_chk.sv : bound assertions for slr_sqrt
// ============================================================================

// SYNCASYNCNET is waived, because Verilator reports the use of rst_n in
// disable iff against the asynchronous reset of the design.
/* verilator lint_off SYNCASYNCNET */

module slr_sqrt_chk #(
    parameter  int IN_W    = 32,
    parameter  int TAG_W   = 1,
    localparam int OUT_W   = IN_W / 2,
    localparam int LATENCY = OUT_W
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [ IN_W-1:0] in_radicand,
    input logic [TAG_W-1:0] in_tag,
    input logic             out_valid,
    input logic [OUT_W-1:0] out_root,
    input logic [TAG_W-1:0] out_tag
);

  // Failure count, read by testbenches
  int unsigned failures = 0;

  // Root within its bounds
  function automatic bit root_ok(logic [IN_W-1:0] radicand, logic [OUT_W-1:0] root);
    longint unsigned square;
    longint unsigned next_square;
    square      = longint'(root) * longint'(root);
    next_square = square + 2 * longint'(root) + 1;
    return longint'(radicand) >= square && longint'(radicand) < next_square;
  endfunction

  // TICKCOUNT is waived, because a history as deep as the latency is cheap
  // at these widths.
  /* verilator lint_off TICKCOUNT */
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
  else begin
    failures++;
    $error("slr_sqrt: result missing after %0d cycles", LATENCY);
  end

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##LATENCY !out_valid)
  else begin
    failures++;
    $error("slr_sqrt: result without an operation");
  end

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_tag == $past(
      in_tag, LATENCY
  ))
  else begin
    failures++;
    $error("slr_sqrt: tag changed on the way");
  end

  a_root :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY root_ok(
      $past(in_radicand, LATENCY), out_root
  ))
  else begin
    failures++;
    $error("slr_sqrt: root %0d out of bounds", out_root);
  end

  /* verilator lint_on TICKCOUNT */

endmodule

bind slr_sqrt slr_sqrt_chk #(
    .IN_W (IN_W),
    .TAG_W(TAG_W)
) u_slr_sqrt_chk (.*);

/* verilator lint_on SYNCASYNCNET */
