// ============================================================================
// tb.sv : top-level testbench of slr_top
// ============================================================================

`include "tb_macros.svh"

module tb;

  import tb_common_pkg::*;
  import tb_pkg::*;

  // --------------------------------------------------------------------------
  // Clock, cycle count and end of test
  // --------------------------------------------------------------------------
  logic   clk;
  longint cycle;
  logic   run_done;

  tb_harness #(
    .FIRST_CYCLE(FIRST_CYCLE)
  ) u_harness (
    .clk  (clk),
    .cycle(cycle),
    .done (run_done)
  );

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

  // Register port of the directed tests, and of the design
  tb_axil_if #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W)
  ) u_axil (
    .clk  (clk),
    .cycle(cycle)
  );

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
    .s_axil_awready(u_axil.awready),
    .s_axil_wdata  (case_wdata),
    .s_axil_wstrb  (case_wstrb),
    .s_axil_wvalid (case_wvalid),
    .s_axil_wready (u_axil.wready),
    .s_axil_bresp  (u_axil.bresp),
    .s_axil_bvalid (u_axil.bvalid),
    .s_axil_bready (case_bready),
    .s_axil_araddr (case_araddr),
    .s_axil_arvalid(case_arvalid),
    .s_axil_arready(u_axil.arready),
    .s_axil_rdata  (u_axil.rdata),
    .s_axil_rresp  (u_axil.rresp),
    .s_axil_rvalid (u_axil.rvalid),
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
    .axil           (u_axil)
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
    .s_axil_awaddr  (case_active ? case_awaddr : u_axil.awaddr),
    .s_axil_awvalid (case_active ? case_awvalid : u_axil.awvalid),
    .s_axil_awready (u_axil.awready),
    .s_axil_wdata   (case_active ? case_wdata : u_axil.wdata),
    .s_axil_wstrb   (case_active ? case_wstrb : u_axil.wstrb),
    .s_axil_wvalid  (case_active ? case_wvalid : u_axil.wvalid),
    .s_axil_wready  (u_axil.wready),
    .s_axil_bresp   (u_axil.bresp),
    .s_axil_bvalid  (u_axil.bvalid),
    .s_axil_bready  (case_active ? case_bready : u_axil.bready),
    .s_axil_araddr  (case_active ? case_araddr : u_axil.araddr),
    .s_axil_arvalid (case_active ? case_arvalid : u_axil.arvalid),
    .s_axil_arready (u_axil.arready),
    .s_axil_rdata   (u_axil.rdata),
    .s_axil_rresp   (u_axil.rresp),
    .s_axil_rvalid  (u_axil.rvalid),
    .s_axil_rready  (case_active ? case_rready : u_axil.rready)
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
  // End of test
  // --------------------------------------------------------------------------
  assign run_done = case_active ?
                    case_done && records_received + records_lost >= records_expected : test_done;

  // The limits are the first cycle a run may not reach
  initial begin
    #2;
    deadline = (case_active ? case_cycle_limit : DIRECTED_LIMIT) - 1;
    u_harness.wait_end();
`ifndef SLR_GATE_LEVEL
    u_dut.u_accum.u_tb_accum_mon.report();
`endif
    if (records_received + records_lost != records_expected) begin
      `TB_ERROR(("%0d records received and %0d lost at resets, %0d expected", records_received,
                 records_lost, records_expected))
    end
    $display("cycle %0d: %0d records received, %0d lost at resets, %0d shot sequence numbers",
             cycle, records_received, records_lost, announced_total);
    u_harness.finish();
  end

endmodule
