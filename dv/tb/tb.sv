// ============================================================================
// tb.sv : top-level testbench of slr_top
// ============================================================================

`include "tb_macros.svh"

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

  // Cycle n ends with rising edge n. Processes woken by that edge still see n.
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
  logic                case_active;
  logic                case_done;
  longint              case_cycle_limit;
  logic                case_rst_n;
  adc_data_t           case_adc_data;
  logic [CHANNELS-1:0] case_adc_valid;
  logic [CHANNELS-1:0] case_adc_trigger;
  t0_data_t            case_t0_data;
  logic                case_t0_valid;
  logic [TOD_W-1:0]    case_tod_time;
  logic                case_nav_tvalid;
  logic [NAV_W-1:0]    case_nav_tdata;
  logic                case_rec_tready;
  logic [ADDR_W-1:0]   case_awaddr;
  logic                case_awvalid;
  logic [DATA_W-1:0]   case_wdata;
  logic [STRB_W-1:0]   case_wstrb;
  logic                case_wvalid;
  logic                case_bready;
  logic [ADDR_W-1:0]   case_araddr;
  logic                case_arvalid;
  logic                case_rready;

  tb_case u_case (
    .clk           (clk),
    .cycle         (cycle),
    .active        (case_active),
    .done          (case_done),
    .cycle_limit   (case_cycle_limit),
    .rst_n         (case_rst_n),
    .adc_data      (case_adc_data),
    .adc_valid     (case_adc_valid),
    .adc_trigger   (case_adc_trigger),
    .t0_data       (case_t0_data),
    .t0_valid      (case_t0_valid),
    .tod_time      (case_tod_time),
    .s_nav_tvalid  (case_nav_tvalid),
    .s_nav_tdata   (case_nav_tdata),
    .m_rec_tready  (case_rec_tready),
    .s_axil_awaddr (case_awaddr),
    .s_axil_awvalid(case_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (case_wdata),
    .s_axil_wstrb  (case_wstrb),
    .s_axil_wvalid (case_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (case_bready),
    .s_axil_araddr (case_araddr),
    .s_axil_arvalid(case_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (case_rready)
  );

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------
  logic                test_active;
  logic                test_done;
  logic                test_rst_n;
  adc_data_t           test_adc_data;
  logic [CHANNELS-1:0] test_adc_valid;
  logic [CHANNELS-1:0] test_adc_trigger;
  t0_data_t            test_t0_data;
  logic                test_t0_valid;
  logic [TOD_W-1:0]    test_tod_time;
  logic                test_nav_tvalid;
  logic [NAV_W-1:0]    test_nav_tdata;
  logic                test_rec_tready;
  logic [ADDR_W-1:0]   test_awaddr;
  logic                test_awvalid;
  logic [DATA_W-1:0]   test_wdata;
  logic [STRB_W-1:0]   test_wstrb;
  logic                test_wvalid;
  logic                test_bready;
  logic [ADDR_W-1:0]   test_araddr;
  logic                test_arvalid;
  logic                test_rready;

  tb_directed u_directed (
    .clk            (clk),
    .cycle          (cycle),
    .active         (test_active),
    .done           (test_done),
    .rst_n          (test_rst_n),
    .adc_data       (test_adc_data),
    .adc_valid      (test_adc_valid),
    .adc_trigger    (test_adc_trigger),
    .t0_data        (test_t0_data),
    .t0_valid       (test_t0_valid),
    .tod_time       (test_tod_time),
    .shot_seq_valid (shot_seq_valid),
    .shot_seq_number(shot_seq_number),
    .s_nav_tvalid   (test_nav_tvalid),
    .s_nav_tready   (s_nav_tready),
    .s_nav_tdata    (test_nav_tdata),
    .m_rec_tvalid   (m_rec_tvalid),
    .m_rec_tready   (test_rec_tready),
    .s_axil_awaddr  (test_awaddr),
    .s_axil_awvalid (test_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wdata   (test_wdata),
    .s_axil_wstrb   (test_wstrb),
    .s_axil_wvalid  (test_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (test_bready),
    .s_axil_araddr  (test_araddr),
    .s_axil_arvalid (test_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (test_rready)
  );

  // --------------------------------------------------------------------------
  // Input select
  // --------------------------------------------------------------------------
  assign rst_n          = case_active ? case_rst_n : test_rst_n;
  assign adc_data       = case_active ? case_adc_data : test_adc_data;
  assign adc_valid      = case_active ? case_adc_valid : test_adc_valid;
  assign adc_trigger    = case_active ? case_adc_trigger : test_adc_trigger;
  assign t0_data        = case_active ? case_t0_data : test_t0_data;
  assign t0_valid       = case_active ? case_t0_valid : test_t0_valid;
  assign tod_time       = case_active ? case_tod_time : test_tod_time;
  assign s_nav_tvalid   = case_active ? case_nav_tvalid : test_nav_tvalid;
  assign s_nav_tdata    = case_active ? case_nav_tdata : test_nav_tdata;
  assign m_rec_tready   = case_active ? case_rec_tready : test_rec_tready;
  assign s_axil_awaddr  = case_active ? case_awaddr : test_awaddr;
  assign s_axil_awvalid = case_active ? case_awvalid : test_awvalid;
  assign s_axil_wdata   = case_active ? case_wdata : test_wdata;
  assign s_axil_wstrb   = case_active ? case_wstrb : test_wstrb;
  assign s_axil_wvalid  = case_active ? case_wvalid : test_wvalid;
  assign s_axil_bready  = case_active ? case_bready : test_bready;
  assign s_axil_araddr  = case_active ? case_araddr : test_araddr;
  assign s_axil_arvalid = case_active ? case_arvalid : test_arvalid;
  assign s_axil_rready  = case_active ? case_rready : test_rready;

  // --------------------------------------------------------------------------
  // Design under test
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
    longint limit;
    #2;
    if (case_active === test_active) begin
      `TB_ERROR(("give exactly one of +case=FOLDER and +test=NAME"))
      $display("TEST FAILED");
      $finish;
    end
    limit = case_active ? case_cycle_limit : DIRECTED_LIMIT;
    forever begin
      @(posedge clk);
      if (case_active ? (case_done && records_received + records_lost >= records_expected) : test_done) break;
      if (cycle >= limit) begin
        `TB_ERROR(("watchdog: test not finished after %0d cycles", cycle))
        break;
      end
    end
    repeat (4) @(posedge clk);
`ifndef SLR_GATE_LEVEL
    u_dut.u_accum.u_tb_accum_mon.report();
`endif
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
