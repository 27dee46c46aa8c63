// ============================================================================
// slr_fv_reset.sv : reset in the first cycle of a proof
// ============================================================================

// The reset is low in the first cycle only. Every control flop is reset and
// every other flop starts at an arbitrary value in a proof, so a later reset
// gives the same states as this one.
module slr_fv_reset (
    input  logic clk,
    input  logic rst_n,
    output logic started
);

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  assign started = started_q;

endmodule
