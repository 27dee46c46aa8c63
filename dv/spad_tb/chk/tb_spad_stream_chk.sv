// ============================================================================
// tb_spad_stream_chk.sv : AXI4-Stream master rules of the histogram port
// ============================================================================

`include "tb_spad_macros.svh"

module tb_spad_stream_chk
  import slr_spad_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   m_hist_tvalid,
  input logic                   m_hist_tready,
  input logic [HIST_DATA_W-1:0] m_hist_tdata,
  input logic                   m_hist_tlast
);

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

  // The properties read the internal reset as sampled at the edge, so the
  // edge that ends the reset still sees the reset values of the outputs
  logic working;

  assign working = !in_reset;

  // tvalid never unknown, so no handshake is ambiguous
  a_tvalid_known: assert property (@(posedge clk) disable iff (!rst_n)
    working |-> !$isunknown(m_hist_tvalid))
  else `TB_SPAD_ERROR(("m_hist_tvalid unknown"))

  // A beat offered is known, so an unknown bit never reaches the compare
  a_beat_known: assert property (@(posedge clk) disable iff (!rst_n)
    working && m_hist_tvalid |-> !$isunknown({m_hist_tdata, m_hist_tlast}))
  else `TB_SPAD_ERROR(("m_hist_tdata or m_hist_tlast unknown on a valid beat"))

  // Section 6.1: tvalid, once high, stays high until the beat is taken
  a_tvalid_held: assert property (@(posedge clk) disable iff (!rst_n)
    working && m_hist_tvalid && !m_hist_tready |=> m_hist_tvalid)
  else `TB_SPAD_ERROR(("m_hist_tvalid dropped before the beat was taken"))

  // Section 6.1: the beat does not change while it waits
  a_beat_stable: assert property (@(posedge clk) disable iff (!rst_n)
    working && m_hist_tvalid && !m_hist_tready |=> $stable(m_hist_tdata) && $stable(m_hist_tlast))
  else `TB_SPAD_ERROR(("m_hist_tdata or m_hist_tlast changed while the beat waited"))

  // Back-pressure on a waiting beat
  c_stall: cover property (@(posedge clk) disable iff (!rst_n)
    working && m_hist_tvalid && !m_hist_tready);

endmodule
