// ============================================================================
// tb_reset_chk.sv : no port takes a transfer during the internal reset
// ============================================================================

`include "tb_macros.svh"

// quiet holds every ready and valid that must be low in reset, and NAMES
// their port names, most significant bit first.
module tb_reset_chk
  import tb_common_pkg::*;
#(
  parameter int    WIDTH = 1,
  parameter string NAMES = "quiet"
) (
  input logic             clk,
  input logic             rst_n,
  input logic [WIDTH-1:0] quiet
);

  logic in_reset;

  tb_reset_mirror u_reset (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_reset(in_reset)
  );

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

  for (genvar index = 0; index < WIDTH; index++) begin : g_quiet
    a_low_in_reset: assert property (@(posedge clk) reset_checked |-> quiet[index] === 1'b0)
    else `TB_ERROR(("%s not low in reset", word_of(NAMES, WIDTH - 1 - index)))
  end

endmodule
