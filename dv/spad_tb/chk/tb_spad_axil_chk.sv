// ============================================================================
// tb_spad_axil_chk.sv : AXI4-Lite slave rules of the register port
// ============================================================================

`include "tb_spad_macros.svh"

module tb_spad_axil_chk
  import tb_spad_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input logic [ADDR_W-1:0] s_axil_awaddr,
  input logic              s_axil_awvalid,
  input logic              s_axil_awready,
  input logic [DATA_W-1:0] s_axil_wdata,
  input logic [STRB_W-1:0] s_axil_wstrb,
  input logic              s_axil_wvalid,
  input logic              s_axil_wready,
  input logic [1:0]        s_axil_bresp,
  input logic              s_axil_bvalid,
  input logic              s_axil_bready,
  input logic [ADDR_W-1:0] s_axil_araddr,
  input logic              s_axil_arvalid,
  input logic              s_axil_arready,
  input logic [DATA_W-1:0] s_axil_rdata,
  input logic [1:0]        s_axil_rresp,
  input logic              s_axil_rvalid,
  input logic              s_axil_rready
);

  // --------------------------------------------------------------------------
  // Internal reset as the ports see it
  // --------------------------------------------------------------------------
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

  // --------------------------------------------------------------------------
  // Halves taken and not yet answered
  // --------------------------------------------------------------------------
  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;
  logic ar_handshake;
  logic r_handshake;
  logic aw_open;
  logic w_open;
  logic ar_open;
  logic write_complete;

  assign aw_handshake = s_axil_awvalid && s_axil_awready;
  assign w_handshake  = s_axil_wvalid && s_axil_wready;
  assign b_handshake  = s_axil_bvalid && s_axil_bready;
  assign ar_handshake = s_axil_arvalid && s_axil_arready;
  assign r_handshake  = s_axil_rvalid && s_axil_rready;

  // The later half of a write is taken in this cycle
  assign write_complete = (aw_handshake || aw_open) && (w_handshake || w_open) &&
                          !(aw_open && w_open);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else if (in_reset) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_handshake) begin
        aw_open <= 1'b1;
      end else if (b_handshake) begin
        aw_open <= 1'b0;
      end
      if (w_handshake) begin
        w_open <= 1'b1;
      end else if (b_handshake) begin
        w_open <= 1'b0;
      end
      if (ar_handshake) begin
        ar_open <= 1'b1;
      end else if (r_handshake) begin
        ar_open <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Control outputs never unknown, so no handshake is ambiguous
  a_control_known: assert property (@(posedge clk) disable iff (!rst_n)
    working |-> !$isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}))
  else `TB_SPAD_ERROR(("register port control output unknown"))

  // Section 7.1: each ready is high exactly while its half may be taken
  a_awready_rule: assert property (@(posedge clk) disable iff (!rst_n)
    working |-> s_axil_awready == !aw_open)
  else `TB_SPAD_ERROR(("s_axil_awready is %0b with a write address %0s", s_axil_awready,
                       aw_open ? "taken" : "not taken"))

  a_wready_rule: assert property (@(posedge clk) disable iff (!rst_n)
    working |-> s_axil_wready == !w_open)
  else `TB_SPAD_ERROR(("s_axil_wready is %0b with write data %0s", s_axil_wready,
                       w_open ? "taken" : "not taken"))

  a_arready_rule: assert property (@(posedge clk) disable iff (!rst_n)
    working |-> s_axil_arready == !ar_open)
  else `TB_SPAD_ERROR(("s_axil_arready is %0b with a read %0s", s_axil_arready,
                       ar_open ? "taken" : "not taken"))

  // Section 7.1: responses in the cycle after the later handshake
  a_bvalid_timing: assert property (@(posedge clk) disable iff (!rst_n)
    working && write_complete |=> s_axil_bvalid)
  else `TB_SPAD_ERROR(("s_axil_bvalid not high in the cycle after the later write handshake"))

  a_rvalid_timing: assert property (@(posedge clk) disable iff (!rst_n)
    working && ar_handshake |=> s_axil_rvalid)
  else `TB_SPAD_ERROR(("s_axil_rvalid not high in the cycle after the read handshake"))

  // Responses only for taken requests, so none is invented or repeated
  a_b_for_taken_write: assert property (@(posedge clk) disable iff (!rst_n)
    working && s_axil_bvalid |-> aw_open && w_open)
  else `TB_SPAD_ERROR(("write response without a taken address and data"))

  a_r_for_taken_read: assert property (@(posedge clk) disable iff (!rst_n)
    working && s_axil_rvalid |-> ar_open)
  else `TB_SPAD_ERROR(("read response without a taken read address"))

  // Responses held and stable until taken (AXI4-Lite handshake rule)
  a_bvalid_held: assert property (@(posedge clk) disable iff (!rst_n)
    working && s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else `TB_SPAD_ERROR(("s_axil_bvalid dropped or s_axil_bresp changed before the response was taken"))

  a_rvalid_held: assert property (@(posedge clk) disable iff (!rst_n)
    working && s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rresp) &&
                                         $stable(s_axil_rdata))
  else `TB_SPAD_ERROR(("s_axil_rvalid dropped or the read response changed before it was taken"))

  // OKAY and SLVERR are the only responses of section 7.1
  a_bresp_legal: assert property (@(posedge clk) disable iff (!rst_n)
    working && s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR)
  else `TB_SPAD_ERROR(("s_axil_bresp is neither OKAY nor SLVERR"))

  a_rresp_legal: assert property (@(posedge clk) disable iff (!rst_n)
    working && s_axil_rvalid |-> s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR)
  else `TB_SPAD_ERROR(("s_axil_rresp is neither OKAY nor SLVERR"))

  // Master side, so a testbench fault is not blamed on the slave
  a_awvalid_held: assert property (@(posedge clk) disable iff (!rst_n)
    working && s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
  else `TB_SPAD_ERROR(("testbench dropped s_axil_awvalid before it was taken"))

  a_wvalid_held: assert property (@(posedge clk) disable iff (!rst_n)
    working && s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata) &&
                                         $stable(s_axil_wstrb))
  else `TB_SPAD_ERROR(("testbench dropped s_axil_wvalid before it was taken"))

  a_arvalid_held: assert property (@(posedge clk) disable iff (!rst_n)
    working && s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
  else `TB_SPAD_ERROR(("testbench dropped s_axil_arvalid before it was taken"))

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_aw_before_w: cover property (@(posedge clk) disable iff (!rst_n)
    working && aw_handshake && !w_handshake && !w_open);

  c_w_before_aw: cover property (@(posedge clk) disable iff (!rst_n)
    working && w_handshake && !aw_handshake && !aw_open);

  c_read_beside_write: cover property (@(posedge clk) disable iff (!rst_n)
    working && ar_handshake && aw_handshake && w_handshake);

  c_slverr: cover property (@(posedge clk) disable iff (!rst_n)
    working && s_axil_bvalid && s_axil_bresp == RESP_SLVERR);

endmodule
