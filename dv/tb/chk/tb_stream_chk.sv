// ============================================================================
// tb_stream_chk.sv : AXI4-Stream master rules
// ============================================================================

`include "tb_macros.svh"

module tb_stream_chk #(
  parameter int    DATA_W = 8,
  parameter string NAME   = "stream"
) (
  input logic              clk,
  input logic              rst_n,
  input logic              tvalid,
  input logic              tready,
  input logic [DATA_W-1:0] tdata,
  input logic              tlast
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

  a_valid_known: assert property (@(posedge clk) disable iff (in_reset)
    !$isunknown(tvalid))
  else `TB_ERROR(("%s: tvalid unknown", NAME))

  a_valid_held: assert property (@(posedge clk) disable iff (in_reset)
    tvalid && !tready |=> tvalid)
  else `TB_ERROR(("%s: tvalid dropped before the beat was taken", NAME))

  a_data_stable: assert property (@(posedge clk) disable iff (in_reset)
    tvalid && !tready |=> $stable(tdata) && $stable(tlast))
  else `TB_ERROR(("%s: tdata or tlast changed while stalled", NAME))

  a_single_beat: assert property (@(posedge clk) disable iff (in_reset)
    tvalid |-> tlast)
  else `TB_ERROR(("%s: tlast low on a beat", NAME))

endmodule
