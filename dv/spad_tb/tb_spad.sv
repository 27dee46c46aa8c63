// ============================================================================
// tb_spad.sv : top-level testbench of slr_spad_top
// ============================================================================

`include "tb_macros.svh"

module tb_spad;

  import slr_spad_pkg::*;
  import tb_common_pkg::*;
  import tb_spad_pkg::*;

  // --------------------------------------------------------------------------
  // Clock, cycle count and end of test
  // --------------------------------------------------------------------------
  logic   clk;
  longint cycle;
  logic   stim_done;

  tb_harness u_harness (
    .clk  (clk),
    .cycle(cycle),
    .done (stim_done)
  );

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  // The checkers take rst_n as an asynchronous reset and the stream monitor
  // samples it at the clock
  /* verilator lint_off SYNCASYNCNET */
  logic                         rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                         tdc_shot_start;
  logic                         tdc_shot_end;
  logic [BEAMS-1:0]             tdc_event_valid;
  logic [BEAMS-1:0][CODE_W-1:0] tdc_event_code;
  logic [TOD_W-1:0]             tod_time;
  logic                         m_hist_tvalid;
  logic                         m_hist_tready;
  logic [HIST_DATA_W-1:0]       m_hist_tdata;
  logic                         m_hist_tlast;

  tb_axil_if #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W)
  ) u_axil (
    .clk  (clk),
    .cycle(cycle)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  int     beats_received;
  int     beats_expected;

  tb_spad_stim u_stim (
    .clk            (clk),
    .cycle          (cycle),
    .done           (stim_done),
    .beats_received (beats_received),
    .beats_expected (beats_expected),
    .rst_n          (rst_n),
    .tdc_shot_start (tdc_shot_start),
    .tdc_shot_end   (tdc_shot_end),
    .tdc_event_valid(tdc_event_valid),
    .tdc_event_code (tdc_event_code),
    .tod_time       (tod_time),
    .m_hist_tvalid  (m_hist_tvalid),
    .m_hist_tready  (m_hist_tready),
    .axil           (u_axil)
  );

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  slr_spad_top u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .tdc_shot_start (tdc_shot_start),
    .tdc_shot_end   (tdc_shot_end),
    .tdc_event_valid(tdc_event_valid),
    .tdc_event_code (tdc_event_code),
    .tod_time       (tod_time),
    .m_hist_tvalid  (m_hist_tvalid),
    .m_hist_tready  (m_hist_tready),
    .m_hist_tdata   (m_hist_tdata),
    .m_hist_tlast   (m_hist_tlast),
    .s_axil_awaddr  (u_axil.awaddr),
    .s_axil_awvalid (u_axil.awvalid),
    .s_axil_awready (u_axil.awready),
    .s_axil_wdata   (u_axil.wdata),
    .s_axil_wstrb   (u_axil.wstrb),
    .s_axil_wvalid  (u_axil.wvalid),
    .s_axil_wready  (u_axil.wready),
    .s_axil_bresp   (u_axil.bresp),
    .s_axil_bvalid  (u_axil.bvalid),
    .s_axil_bready  (u_axil.bready),
    .s_axil_araddr  (u_axil.araddr),
    .s_axil_arvalid (u_axil.arvalid),
    .s_axil_arready (u_axil.arready),
    .s_axil_rdata   (u_axil.rdata),
    .s_axil_rresp   (u_axil.rresp),
    .s_axil_rvalid  (u_axil.rvalid),
    .s_axil_rready  (u_axil.rready)
  );

  // --------------------------------------------------------------------------
  // Histogram stream
  // --------------------------------------------------------------------------
  tb_spad_beats u_beats (
    .clk           (clk),
    .cycle         (cycle),
    .rst_n         (rst_n),
    .m_hist_tvalid (m_hist_tvalid),
    .m_hist_tready (m_hist_tready),
    .m_hist_tdata  (m_hist_tdata),
    .m_hist_tlast  (m_hist_tlast),
    .received      (beats_received),
    .expected_count(beats_expected)
  );

  // --------------------------------------------------------------------------
  // Reports and verdict
  // --------------------------------------------------------------------------
  initial begin
    u_harness.wait_end();
    u_beats.report();
`ifndef SLR_GATE_LEVEL
    u_dut.u_tb_raw_mon.report();
    u_dut.u_tb_event_chk.report();
    u_dut.u_tb_order_chk.report();
`endif
    $display("cycle %0d: %0d errors", cycle, errors);
    u_harness.finish();
  end

endmodule
