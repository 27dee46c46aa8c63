// ============================================================================
// tb_spad_reset_chk.sv : no port takes a transfer during the internal reset
// ============================================================================

`include "tb_spad_macros.svh"

module tb_spad_reset_chk (
  input logic clk,
  input logic rst_n,
  input logic s_axil_awready,
  input logic s_axil_wready,
  input logic s_axil_arready,
  input logic s_axil_bvalid,
  input logic s_axil_rvalid,
  input logic m_hist_tvalid
);

  // The internal reset holds from the fall of rst_n to the second rising
  // edge with rst_n high
  logic [1:0] reset_sync;
  logic       in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_sync <= 2'b00;
    end else begin
      reset_sync <= {reset_sync[0], 1'b1};
    end
  end

  assign in_reset = !reset_sync[1];

  // With a random start state the internal reset may already be low at time
  // 0, so the falling edge of rst_n never reaches the flops behind it and they
  // only clear at the first rising edge. The checks start after that edge.
  logic armed;

  initial begin
    armed = 1'b0;
    @(posedge clk);
    armed = 1'b1;
  end

  logic reset_checked;

  assign reset_checked = armed && in_reset;

  // Section 3: every ready and valid of the ports is low in reset
  a_awready_reset: assert property (@(posedge clk) reset_checked |-> s_axil_awready === 1'b0)
  else `TB_SPAD_ERROR(("s_axil_awready not low in reset"))

  a_wready_reset: assert property (@(posedge clk) reset_checked |-> s_axil_wready === 1'b0)
  else `TB_SPAD_ERROR(("s_axil_wready not low in reset"))

  a_arready_reset: assert property (@(posedge clk) reset_checked |-> s_axil_arready === 1'b0)
  else `TB_SPAD_ERROR(("s_axil_arready not low in reset"))

  a_bvalid_reset: assert property (@(posedge clk) reset_checked |-> s_axil_bvalid === 1'b0)
  else `TB_SPAD_ERROR(("s_axil_bvalid not low in reset"))

  a_rvalid_reset: assert property (@(posedge clk) reset_checked |-> s_axil_rvalid === 1'b0)
  else `TB_SPAD_ERROR(("s_axil_rvalid not low in reset"))

  a_tvalid_reset: assert property (@(posedge clk) reset_checked |-> m_hist_tvalid === 1'b0)
  else `TB_SPAD_ERROR(("m_hist_tvalid not low in reset"))

endmodule
