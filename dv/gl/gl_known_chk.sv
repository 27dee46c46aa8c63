// ============================================================================
// gl_known_chk.sv : control outputs known after reset at gate level
// ============================================================================

`include "tb_macros.svh"

module gl_known_chk (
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

  // --------------------------------------------------------------------------
  // Internal reset
  // --------------------------------------------------------------------------
  // Mirrors the two-flop reset synchronizer of the top. Its flops start
  // unknown like those of the netlist, so the checks wait for the first
  // assertion of rst_n.
  logic [1:0] reset_sync;
  logic       reset_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_sync <= 2'b00;
    end else begin
      reset_sync <= {reset_sync[0], 1'b1};
    end
  end

  initial begin
    reset_seen = 1'b0;
    wait (rst_n === 1'b0);
    reset_seen = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Known outputs
  // --------------------------------------------------------------------------
  logic [8:0] control;
  longint     cycles_checked;

  assign control = {s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid,
                    s_axil_rvalid, s_nav_tready, m_rec_tvalid, m_rec_tlast,
                    shot_seq_valid};

  initial cycles_checked = 0;

  always @(posedge clk) begin
    if (reset_seen && reset_sync === 2'b11) begin
      cycles_checked++;
      if ($isunknown(control)) begin
        `TB_ERROR(("control output unknown after reset: awready %b wready %b arready %b bvalid %b rvalid %b nav_tready %b rec_tvalid %b rec_tlast %b seq_valid %b",
                   s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid,
                   s_axil_rvalid, s_nav_tready, m_rec_tvalid, m_rec_tlast,
                   shot_seq_valid))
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
