// ============================================================================
// tb_reset_mirror.sv : internal reset of a top as its ports see it
// ============================================================================

// The internal reset holds from the fall of rst_n to the second rising edge
// with rst_n high, as in the two-flop synchronizer of each top.
module tb_reset_mirror (
  input  logic clk,
  input  logic rst_n,
  output logic in_reset
);

  logic [1:0] reset_sync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_sync <= 2'b00;
    end else begin
      reset_sync <= {reset_sync[0], 1'b1};
    end
  end

  assign in_reset = !reset_sync[1];

endmodule
