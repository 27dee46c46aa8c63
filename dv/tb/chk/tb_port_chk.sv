// ============================================================================
// tb_port_chk.sv : nav, record and sequence port rules after reset
// ============================================================================

`include "tb_macros.svh"

module tb_port_chk (
  input logic clk,
  input logic rst_n,
  input logic s_nav_tready,
  input logic m_rec_tlast,
  input logic shot_seq_valid
);

  logic in_reset;

  tb_reset_mirror u_reset (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_reset(in_reset)
  );

  // Known outside reset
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
