// ============================================================================
// slr_fifo_chk.sv : bound assertions for slr_fifo
// ============================================================================

// SYNCASYNCNET is waived, because Verilator reports the use of rst_n in
// disable iff against the asynchronous reset of the design.
/* verilator lint_off SYNCASYNCNET */

module slr_fifo_chk #(
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               full,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  // Failure count, read by testbenches
  int unsigned failures = 0;

  // ----------------------------------------------------------------------------
  // Caller rules
  // ----------------------------------------------------------------------------

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else begin
    failures++;
    $error("slr_fifo: push while full");
  end

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else begin
    failures++;
    $error("slr_fifo: pop while empty");
  end

  // ----------------------------------------------------------------------------
  // Occupancy
  // ----------------------------------------------------------------------------

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else begin
    failures++;
    $error("slr_fifo: count %0d above depth", count);
  end

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      full == (int'(count) == DEPTH) && empty == (count == '0))
  else begin
    failures++;
    $error("slr_fifo: flags disagree with count %0d", count);
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> int'(count) == int'($past(
      count
  )) + int'($past(
      push && !full
  )) - int'($past(
      pop && !empty
  )))
  else begin
    failures++;
    $error("slr_fifo: count stepped wrongly to %0d", count);
  end

endmodule

bind slr_fifo slr_fifo_chk #(.DEPTH(DEPTH)) u_slr_fifo_chk (.*);

/* verilator lint_on SYNCASYNCNET */
