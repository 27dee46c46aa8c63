// ============================================================================
// tb_spad.sv : top-level testbench of slr_spad_top
// ============================================================================

`include "tb_spad_macros.svh"

module tb_spad;

  import slr_spad_pkg::*;
  import tb_spad_pkg::*;

  // --------------------------------------------------------------------------
  // Clock and cycle count
  // --------------------------------------------------------------------------
  logic   clk;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Cycle n ends with rising edge n. Processes woken by that edge still see n.
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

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
  logic [ADDR_W-1:0]            s_axil_awaddr;
  logic                         s_axil_awvalid;
  logic                         s_axil_awready;
  logic [DATA_W-1:0]            s_axil_wdata;
  logic [STRB_W-1:0]            s_axil_wstrb;
  logic                         s_axil_wvalid;
  logic                         s_axil_wready;
  logic [1:0]                   s_axil_bresp;
  logic                         s_axil_bvalid;
  logic                         s_axil_bready;
  logic [ADDR_W-1:0]            s_axil_araddr;
  logic                         s_axil_arvalid;
  logic                         s_axil_arready;
  logic [DATA_W-1:0]            s_axil_rdata;
  logic [1:0]                   s_axil_rresp;
  logic                         s_axil_rvalid;
  logic                         s_axil_rready;

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  logic   stim_done;
  longint deadline;
  int     beats_received;
  int     beats_expected;

  tb_spad_stim u_stim (
    .clk            (clk),
    .cycle          (cycle),
    .done           (stim_done),
    .deadline       (deadline),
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
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready)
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
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready)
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
  // End of test and cycle watchdog
  // --------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      if (stim_done) break;
      if (cycle > deadline) begin
        `TB_SPAD_ERROR(("watchdog: cycle %0d passed the deadline of the running command",
                        cycle))
        break;
      end
    end
    repeat (4) @(posedge clk);
    u_beats.report();
    u_dut.u_tb_raw_mon.report();
    u_dut.u_tb_event_chk.report();
    u_dut.u_tb_order_chk.report();
    $display("cycle %0d: %0d errors", cycle, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
