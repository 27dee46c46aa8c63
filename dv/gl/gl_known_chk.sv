// ============================================================================
// gl_known_chk.sv : control outputs known after reset at gate level
// ============================================================================

`include "tb_macros.svh"

// control holds the top's control outputs and NAMES their port names, most
// significant bit first.
module gl_known_chk
  import tb_common_pkg::*;
#(
  parameter int    WIDTH = 1,
  parameter string NAMES = "control"
) (
  input logic             clk,
  input logic             rst_n,
  input logic [WIDTH-1:0] control
);

  // --------------------------------------------------------------------------
  // Internal reset
  // --------------------------------------------------------------------------
  // The mirror's flops start unknown like those of the netlist and shift ones
  // in without a reset, so the checks also wait for the first assertion of
  // rst_n.
  logic in_reset;
  logic reset_seen;

  tb_reset_mirror u_reset (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_reset(in_reset)
  );

  initial begin
    reset_seen = 1'b0;
    wait (rst_n === 1'b0);
    reset_seen = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Known outputs
  // --------------------------------------------------------------------------
  longint cycles_checked;

  function automatic string control_values();
    string text;
    text = "";
    for (int index = WIDTH - 1; index >= 0; index--) begin
      text = {text, (index == WIDTH - 1) ? "" : " ", word_of(NAMES, WIDTH - 1 - index),
              $sformatf(" %b", control[index])};
    end
    return text;
  endfunction

  initial cycles_checked = 0;

  always @(posedge clk) begin
    if (reset_seen && in_reset === 1'b0) begin
      cycles_checked++;
      if ($isunknown(control)) begin
        `TB_ERROR(("control output unknown after reset: %s", control_values()))
      end
    end
  end

  // A run that never leaves reset has checked nothing, so it fails.
  final begin
    $display("gl_known_chk: %0d cycles checked after reset", cycles_checked);
    if (cycles_checked == 0) begin
      $error("gl_known_chk: reset never ended, no cycle checked");
    end
  end

endmodule
