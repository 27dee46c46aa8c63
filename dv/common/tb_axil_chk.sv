// ============================================================================
// tb_axil_chk.sv : AXI4-Lite slave rules of a register port
// ============================================================================

`include "tb_macros.svh"

// EXACT_TIMING adds the stricter rules of a port that answers every request
// in the cycle after it: each ready is high exactly while its half may be
// taken, and each response rises in the cycle after the later handshake. A
// port with table windows that answer later leaves it clear. The ports carry
// the names of the register port of both tops, so a bind connects them by
// name with .* alone.
module tb_axil_chk
  import tb_common_pkg::*;
#(
  parameter int ADDR_W       = 12,
  parameter int DATA_W       = 32,
  parameter bit EXACT_TIMING = 1'b0
) (
  input logic                clk,
  input logic                rst_n,
  input logic [ADDR_W-1:0]   s_axil_awaddr,
  input logic                s_axil_awvalid,
  input logic                s_axil_awready,
  input logic [DATA_W-1:0]   s_axil_wdata,
  input logic [DATA_W/8-1:0] s_axil_wstrb,
  input logic                s_axil_wvalid,
  input logic                s_axil_wready,
  input logic [1:0]          s_axil_bresp,
  input logic                s_axil_bvalid,
  input logic                s_axil_bready,
  input logic [ADDR_W-1:0]   s_axil_araddr,
  input logic                s_axil_arvalid,
  input logic                s_axil_arready,
  input logic [DATA_W-1:0]   s_axil_rdata,
  input logic [1:0]          s_axil_rresp,
  input logic                s_axil_rvalid,
  input logic                s_axil_rready
);

  // --------------------------------------------------------------------------
  // Internal reset
  // --------------------------------------------------------------------------
  logic in_reset;

  tb_reset_mirror u_reset (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_reset(in_reset)
  );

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

  assign aw_handshake = s_axil_awvalid && s_axil_awready;
  assign w_handshake  = s_axil_wvalid && s_axil_wready;
  assign b_handshake  = s_axil_bvalid && s_axil_bready;
  assign ar_handshake = s_axil_arvalid && s_axil_arready;
  assign r_handshake  = s_axil_rvalid && s_axil_rready;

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
  // These are disabled while the internal reset holds, read without
  // sampling, so the edge that ends the reset is checked as well.

  // Control outputs never unknown, so no handshake is ambiguous
  a_control_known: assert property (@(posedge clk) disable iff (in_reset)
    !$isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid}))
  else `TB_ERROR(("register port control output unknown"))

  // Responses held and stable until taken
  a_bvalid_held: assert property (@(posedge clk) disable iff (in_reset)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else `TB_ERROR(("s_axil_bvalid dropped or s_axil_bresp changed before the response was taken"))

  a_rvalid_held: assert property (@(posedge clk) disable iff (in_reset)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rresp) &&
                                        $stable(s_axil_rdata))
  else `TB_ERROR(("s_axil_rvalid dropped or the read response changed before it was taken"))

  // Responses only for taken requests, so none is invented or repeated
  a_b_for_taken_write: assert property (@(posedge clk) disable iff (in_reset)
    s_axil_bvalid |-> aw_open && w_open)
  else `TB_ERROR(("write response without a taken address and data"))

  a_r_for_taken_read: assert property (@(posedge clk) disable iff (in_reset)
    s_axil_rvalid |-> ar_open)
  else `TB_ERROR(("read response without a taken read address"))

  // One write and one read at a time
  a_one_write_address: assert property (@(posedge clk) disable iff (in_reset)
    aw_open |-> !s_axil_awready)
  else `TB_ERROR(("s_axil_awready high while a write is in progress"))

  a_one_write_data: assert property (@(posedge clk) disable iff (in_reset)
    w_open |-> !s_axil_wready)
  else `TB_ERROR(("s_axil_wready high while a write is in progress"))

  a_one_read: assert property (@(posedge clk) disable iff (in_reset)
    ar_open |-> !s_axil_arready)
  else `TB_ERROR(("s_axil_arready high while a read is in progress"))

  // OKAY and SLVERR only
  a_bresp_legal: assert property (@(posedge clk) disable iff (in_reset)
    s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR)
  else `TB_ERROR(("s_axil_bresp is neither OKAY nor SLVERR"))

  a_rresp_legal: assert property (@(posedge clk) disable iff (in_reset)
    s_axil_rvalid |-> s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR)
  else `TB_ERROR(("s_axil_rresp is neither OKAY nor SLVERR"))

  // Master side, so a testbench fault is not blamed on the slave
  a_awvalid_held: assert property (@(posedge clk) disable iff (in_reset)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr))
  else `TB_ERROR(("testbench dropped s_axil_awvalid before it was taken"))

  a_wvalid_held: assert property (@(posedge clk) disable iff (in_reset)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(s_axil_wdata) &&
                                        $stable(s_axil_wstrb))
  else `TB_ERROR(("testbench dropped s_axil_wvalid before it was taken"))

  a_arvalid_held: assert property (@(posedge clk) disable iff (in_reset)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr))
  else `TB_ERROR(("testbench dropped s_axil_arvalid before it was taken"))

  // --------------------------------------------------------------------------
  // Exact timing
  // --------------------------------------------------------------------------
  // These read the internal reset as sampled at the edge, so the edge that
  // ends the reset, which still sees the reset values of the readies, is not
  // checked.
  logic working;
  logic write_complete;

  assign working = !in_reset;

  // The later half of a write is taken in this cycle
  assign write_complete = (aw_handshake || aw_open) && (w_handshake || w_open) &&
                          !(aw_open && w_open);

  if (EXACT_TIMING) begin : g_exact
    a_awready_rule: assert property (@(posedge clk) disable iff (!rst_n)
      working |-> s_axil_awready == !aw_open)
    else `TB_ERROR(("s_axil_awready is %0b with a write address %0s", s_axil_awready,
                    aw_open ? "taken" : "not taken"))

    a_wready_rule: assert property (@(posedge clk) disable iff (!rst_n)
      working |-> s_axil_wready == !w_open)
    else `TB_ERROR(("s_axil_wready is %0b with write data %0s", s_axil_wready,
                    w_open ? "taken" : "not taken"))

    a_arready_rule: assert property (@(posedge clk) disable iff (!rst_n)
      working |-> s_axil_arready == !ar_open)
    else `TB_ERROR(("s_axil_arready is %0b with a read %0s", s_axil_arready,
                    ar_open ? "taken" : "not taken"))

    a_bvalid_timing: assert property (@(posedge clk) disable iff (!rst_n)
      working && write_complete |=> s_axil_bvalid)
    else `TB_ERROR(("s_axil_bvalid not high in the cycle after the later write handshake"))

    a_rvalid_timing: assert property (@(posedge clk) disable iff (!rst_n)
      working && ar_handshake |=> s_axil_rvalid)
    else `TB_ERROR(("s_axil_rvalid not high in the cycle after the read handshake"))
  end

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
