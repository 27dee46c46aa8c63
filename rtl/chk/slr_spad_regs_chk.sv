// ============================================================================
// slr_spad_regs_chk.sv : bound assertions for slr_spad_regs
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */

module slr_spad_regs_chk
  import slr_spad_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,

    // Settings
    input logic      frame_regs_cfg_take,
    input spad_cfg_t regs_frame_cfg,
    input spad_cfg_t staged,
    input spad_cfg_t active,
    input logic      pending,
    input logic      commit_go
);

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("slr_spad_regs: a ready is high in reset");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("slr_spad_regs: write response dropped or changed before it was taken");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) &&
      $stable(s_axil_rresp))
  else $error("slr_spad_regs: read response dropped or changed before it was taken");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> !s_axil_awready && !s_axil_wready)
  else $error("slr_spad_regs: a write taken while a response waits");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("slr_spad_regs: a read taken while a response waits");

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  a_active_on_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frame_regs_cfg_take |=> $stable(active))
  else $error("slr_spad_regs: active settings changed outside a histogram start");

  a_take_gets_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_regs_cfg_take |=> active == $past(regs_frame_cfg, 2))
  else $error("slr_spad_regs: the active copy is not what the opening histogram sampled");

  a_staged_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_go |=> $stable(staged))
  else $error("slr_spad_regs: staged settings changed outside a commit");

  a_frame_sees_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending |-> regs_frame_cfg == staged)
  else $error("slr_spad_regs: a pending commit is not offered to the frame unit");

  a_pending_until_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending && !frame_regs_cfg_take |=> pending)
  else $error("slr_spad_regs: a pending commit was lost");

endmodule

bind slr_spad_regs slr_spad_regs_chk u_slr_spad_regs_chk (
    .*,
    .staged   (staged_q),
    .active   (active_q),
    .pending  (pending_q),
    .commit_go(commit_go)
);

/* verilator lint_on SYNCASYNCNET */
