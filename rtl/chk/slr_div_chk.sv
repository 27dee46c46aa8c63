// ============================================================================
// slr_div_chk.sv : bound assertions for slr_div
// ============================================================================

// SYNCASYNCNET is waived, because Verilator reports the use of rst_n in
// disable iff against the asynchronous reset of the design.
/* verilator lint_off SYNCASYNCNET */

module slr_div_chk #(
    parameter  int DIVIDEND_W = 32,
    parameter  int DIVISOR_W  = 16,
    parameter  int QUOTIENT_W = 16,
    parameter  int TAG_W      = 1,
    localparam int LATENCY    = QUOTIENT_W + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic [DIVIDEND_W-1:0] in_dividend,
    input logic [ DIVISOR_W-1:0] in_divisor,
    input logic [     TAG_W-1:0] in_tag,
    input logic                  out_valid,
    input logic [QUOTIENT_W-1:0] out_quotient,
    input logic [     TAG_W-1:0] out_tag
);

  // Failure count, read by testbenches
  int unsigned failures = 0;

  // Quotient within its bounds
  function automatic bit quotient_ok(logic [DIVIDEND_W-1:0] dividend, logic [DIVISOR_W-1:0] divisor,
                                     logic [QUOTIENT_W-1:0] quotient);
    longint unsigned low;
    if (divisor == '0) begin
      return quotient == '1;
    end
    low = longint'(quotient) * longint'(divisor);
    if (quotient == '1) begin
      return longint'(dividend) >= low;
    end
    return longint'(dividend) >= low && longint'(dividend) < low + longint'(divisor);
  endfunction

  // TICKCOUNT is waived, because a history as deep as the latency is cheap
  // at these widths.
  /* verilator lint_off TICKCOUNT */
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
  else begin
    failures++;
    $error("slr_div: result missing after %0d cycles", LATENCY);
  end

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |-> ##LATENCY !out_valid)
  else begin
    failures++;
    $error("slr_div: result without an operation");
  end

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_tag == $past(
      in_tag, LATENCY
  ))
  else begin
    failures++;
    $error("slr_div: tag changed on the way");
  end

  a_quotient :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY quotient_ok(
      $past(in_dividend, LATENCY), $past(in_divisor, LATENCY), out_quotient
  ))
  else begin
    failures++;
    $error("slr_div: quotient %0d out of bounds", out_quotient);
  end

  /* verilator lint_on TICKCOUNT */

endmodule

bind slr_div slr_div_chk #(
    .DIVIDEND_W(DIVIDEND_W),
    .DIVISOR_W (DIVISOR_W),
    .QUOTIENT_W(QUOTIENT_W),
    .TAG_W     (TAG_W)
) u_slr_div_chk (.*);

/* verilator lint_on SYNCASYNCNET */
