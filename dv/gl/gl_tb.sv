// ============================================================================
// gl_tb.sv : gate-level testbench of slr_top for one model case
// ============================================================================

`include "tb_macros.svh"

// The case driver reads tb.s_nav_tready, so this bench keeps the name tb.
module tb;

  import tb_pkg::*;

  // --------------------------------------------------------------------------
  // Clock and cycle count
  // --------------------------------------------------------------------------
  logic   clk;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    cycle = FIRST_CYCLE;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  logic                rst_n;
  adc_data_t           adc_data;
  logic [CHANNELS-1:0] adc_valid;
  logic [CHANNELS-1:0] adc_trigger;
  t0_data_t            t0_data;
  logic                t0_valid;
  logic [TOD_W-1:0]    tod_time;
  logic                shot_seq_valid;
  logic [SEQ_W-1:0]    shot_seq_number;
  logic                s_nav_tvalid;
  logic                s_nav_tready;
  logic [NAV_W-1:0]    s_nav_tdata;
  logic                m_rec_tvalid;
  logic                m_rec_tready;
  logic [RECORD_W-1:0] m_rec_tdata;
  logic                m_rec_tlast;
  logic [ADDR_W-1:0]   s_axil_awaddr;
  logic                s_axil_awvalid;
  logic                s_axil_awready;
  logic [DATA_W-1:0]   s_axil_wdata;
  logic [STRB_W-1:0]   s_axil_wstrb;
  logic                s_axil_wvalid;
  logic                s_axil_wready;
  logic [1:0]          s_axil_bresp;
  logic                s_axil_bvalid;
  logic                s_axil_bready;
  logic [ADDR_W-1:0]   s_axil_araddr;
  logic                s_axil_arvalid;
  logic                s_axil_arready;
  logic [DATA_W-1:0]   s_axil_rdata;
  logic [1:0]          s_axil_rresp;
  logic                s_axil_rvalid;
  logic                s_axil_rready;

  // --------------------------------------------------------------------------
  // Model case driver
  // --------------------------------------------------------------------------
  logic   case_active;
  logic   case_done;
  longint case_cycle_limit;

  tb_case u_case (
    .clk           (clk),
    .cycle         (cycle),
    .active        (case_active),
    .done          (case_done),
    .cycle_limit   (case_cycle_limit),
    .rst_n         (rst_n),
    .adc_data      (adc_data),
    .adc_valid     (adc_valid),
    .adc_trigger   (adc_trigger),
    .t0_data       (t0_data),
    .t0_valid      (t0_valid),
    .tod_time      (tod_time),
    .s_nav_tvalid  (s_nav_tvalid),
    .s_nav_tdata   (s_nav_tdata),
    .m_rec_tready  (m_rec_tready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready)
  );

  // --------------------------------------------------------------------------
  // Netlist under test
  // --------------------------------------------------------------------------
  slr_top u_dut (
    .clk            (clk),
    .rst_n          (rst_n),
    .adc_data       (adc_data),
    .adc_valid      (adc_valid),
    .adc_trigger    (adc_trigger),
    .t0_data        (t0_data),
    .t0_valid       (t0_valid),
    .tod_time       (tod_time),
    .shot_seq_valid (shot_seq_valid),
    .shot_seq_number(shot_seq_number),
    .s_nav_tvalid   (s_nav_tvalid),
    .s_nav_tready   (s_nav_tready),
    .s_nav_tdata    (s_nav_tdata),
    .m_rec_tvalid   (m_rec_tvalid),
    .m_rec_tready   (m_rec_tready),
    .m_rec_tdata    (m_rec_tdata),
    .m_rec_tlast    (m_rec_tlast),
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
  // Records and sequence numbers
  // --------------------------------------------------------------------------
  int     records_expected;
  int     records_received;
  int     records_lost;
  longint announced_total;

  tb_monitor u_monitor (
    .clk             (clk),
    .cycle           (cycle),
    .rst_n           (rst_n),
    .m_rec_tvalid    (m_rec_tvalid),
    .m_rec_tready    (m_rec_tready),
    .m_rec_tdata     (m_rec_tdata),
    .m_rec_tlast     (m_rec_tlast),
    .shot_seq_valid  (shot_seq_valid),
    .shot_seq_number (shot_seq_number),
    .records_expected(records_expected),
    .records_received(records_received),
    .records_lost    (records_lost),
    .announced_total (announced_total)
  );

  // --------------------------------------------------------------------------
  // End of test and watchdog
  // --------------------------------------------------------------------------
  initial begin
    #2;
    if (case_active !== 1'b1) begin
      `TB_ERROR(("give +case=FOLDER"))
      $display("TEST FAILED");
      $finish;
    end
    forever begin
      @(posedge clk);
      if (case_done && records_received + records_lost >= records_expected) break;
      if (cycle >= case_cycle_limit) begin
        `TB_ERROR(("watchdog: test not finished after %0d cycles", cycle))
        break;
      end
    end
    repeat (4) @(posedge clk);
    if (records_received + records_lost != records_expected) begin
      `TB_ERROR(("%0d records received and %0d lost at resets, %0d expected", records_received,
                 records_lost, records_expected))
    end
    $display("cycle %0d: %0d records received, %0d lost at resets, %0d shot sequence numbers",
             cycle, records_received, records_lost, announced_total);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
