// ============================================================================
// tb_reset_chk.sv : no port takes a transfer during the internal reset
// ============================================================================

`include "tb_macros.svh"

module tb_reset_chk (
  input logic clk,
  input logic rst_n,
  input logic s_axil_awready,
  input logic s_axil_wready,
  input logic s_axil_arready,
  input logic s_axil_bvalid,
  input logic s_axil_rvalid,
  input logic s_nav_tready,
  input logic m_rec_tvalid,
  input logic m_rec_tlast,
  input logic shot_seq_valid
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

  // Ready and valid low in reset
  a_awready_reset: assert property (@(posedge clk) reset_checked |-> s_axil_awready === 1'b0)
  else `TB_ERROR(("s_axil_awready not low in reset"))

  a_wready_reset: assert property (@(posedge clk) reset_checked |-> s_axil_wready === 1'b0)
  else `TB_ERROR(("s_axil_wready not low in reset"))

  a_arready_reset: assert property (@(posedge clk) reset_checked |-> s_axil_arready === 1'b0)
  else `TB_ERROR(("s_axil_arready not low in reset"))

  a_bvalid_reset: assert property (@(posedge clk) reset_checked |-> s_axil_bvalid === 1'b0)
  else `TB_ERROR(("s_axil_bvalid not low in reset"))

  a_rvalid_reset: assert property (@(posedge clk) reset_checked |-> s_axil_rvalid === 1'b0)
  else `TB_ERROR(("s_axil_rvalid not low in reset"))

  a_nav_tready_reset: assert property (@(posedge clk) reset_checked |-> s_nav_tready === 1'b0)
  else `TB_ERROR(("s_nav_tready not low in reset"))

  a_rec_tvalid_reset: assert property (@(posedge clk) reset_checked |-> m_rec_tvalid === 1'b0)
  else `TB_ERROR(("m_rec_tvalid not low in reset"))

  a_seq_valid_reset: assert property (@(posedge clk) reset_checked |-> shot_seq_valid === 1'b0)
  else `TB_ERROR(("shot_seq_valid not low in reset"))

  // Outside reset
  a_nav_tready_known: assert property (@(posedge clk) disable iff (in_reset)
    !$isunknown(s_nav_tready))
  else `TB_ERROR(("s_nav_tready unknown"))

  a_seq_valid_known: assert property (@(posedge clk) disable iff (in_reset)
    !$isunknown(shot_seq_valid))
  else `TB_ERROR(("shot_seq_valid unknown"))

  // A record is always one beat
  a_rec_tlast: assert property (@(posedge clk) disable iff (in_reset)
    m_rec_tlast === 1'b1)
  else `TB_ERROR(("m_rec_tlast not 1"))

  // Counted triggers are rising edges, so pulses are at least two cycles apart
  a_seq_valid_pulse: assert property (@(posedge clk) disable iff (in_reset)
    shot_seq_valid |=> !shot_seq_valid)
  else `TB_ERROR(("shot_seq_valid high in two cycles in a row"))

endmodule
