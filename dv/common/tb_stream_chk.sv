// ============================================================================
// tb_stream_chk.sv : AXI4-Stream master rules of an output port
// ============================================================================

`include "tb_macros.svh"

// SINGLE_BEAT requires tlast on every beat. BEAT_KNOWN requires a known beat
// whenever tvalid is high, for a port whose every data bit is driven.
module tb_stream_chk #(
  parameter int    DATA_W      = 8,
  parameter string NAME        = "stream",
  parameter bit    SINGLE_BEAT = 1'b0,
  parameter bit    BEAT_KNOWN  = 1'b0
) (
  input logic              clk,
  input logic              rst_n,
  input logic              tvalid,
  input logic              tready,
  input logic [DATA_W-1:0] tdata,
  input logic              tlast
);

  logic in_reset;

  tb_reset_mirror u_reset (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_reset(in_reset)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // These are disabled while the internal reset holds, read without
  // sampling, so the edge that ends the reset is checked as well.

  // tvalid never unknown, so no handshake is ambiguous
  a_tvalid_known: assert property (@(posedge clk) disable iff (in_reset)
    !$isunknown(tvalid))
  else `TB_ERROR(("%s: tvalid unknown", NAME))

  // tvalid, once high, stays high until the beat is taken
  a_tvalid_held: assert property (@(posedge clk) disable iff (in_reset)
    tvalid && !tready |=> tvalid)
  else `TB_ERROR(("%s: tvalid dropped before the beat was taken", NAME))

  // The beat does not change while it waits
  a_beat_stable: assert property (@(posedge clk) disable iff (in_reset)
    tvalid && !tready |=> $stable(tdata) && $stable(tlast))
  else `TB_ERROR(("%s: tdata or tlast changed while stalled", NAME))

  if (SINGLE_BEAT) begin : g_single_beat
    a_single_beat: assert property (@(posedge clk) disable iff (in_reset)
      tvalid |-> tlast)
    else `TB_ERROR(("%s: tlast low on a beat", NAME))
  end

  // A beat offered is known, so an unknown bit never reaches the compare.
  // This reads the internal reset as sampled at the edge, so the edge that
  // ends the reset is not checked.
  logic working;

  assign working = !in_reset;

  if (BEAT_KNOWN) begin : g_beat_known
    a_beat_known: assert property (@(posedge clk) disable iff (!rst_n)
      working && tvalid |-> !$isunknown({tdata, tlast}))
    else `TB_ERROR(("%s: tdata or tlast unknown on a valid beat", NAME))
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // Back-pressure on a waiting beat
  c_stall: cover property (@(posedge clk) disable iff (!rst_n)
    working && tvalid && !tready);

endmodule
