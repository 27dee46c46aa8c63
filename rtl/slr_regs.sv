// ============================================================================
// slr_regs.sv : registers, counters and record packer
// ============================================================================

module slr_regs
  import slr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,

    // Record stream
    output logic                m_rec_tvalid,
    input  logic                m_rec_tready,
    output logic [RECORD_W-1:0] m_rec_tdata,
    output logic                m_rec_tlast,

    // Capture
    output logic        regs_capture_enable,
    output logic        regs_capture_commit_pending,
    output place_set_t  regs_capture_place_sw,
    output place_set_t  regs_capture_place_staged,
    input  logic        capture_regs_commit_step1,
    input  logic        capture_regs_commit_step2,
    input  logic        capture_regs_idle,
    input  logic        capture_regs_gate_end,
    input  shot_info_t  capture_regs_shot,
    input  cap_events_t capture_regs_events,

    // Processing settings and tables
    output proc_set_t  regs_proc,
    output logic       regs_gain_table_bank,
    output table_req_t regs_gain_table_req,
    input  table_rsp_t gain_regs_table_rsp,
    output logic       regs_bottom_table_bank,
    output table_req_t regs_bottom_table_req,
    input  table_rsp_t bottom_regs_table_rsp,

    // Results of the gate
    input logic           accum_regs_valid,
    input acc_result_t    accum_regs_result,
    input logic           surf_regs_valid,
    input surf_result_t   surf_regs_result,
    input logic           bottom_regs_valid,
    input bottom_result_t bottom_regs_result,
    input logic           range_regs_valid,
    input range_result_t  range_regs_result,

    // Nav FIFO flush
    output logic regs_range_flush
);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  // Counter order follows the register map from CNT_TRIGGERS on
  localparam int unsigned CNT_TRIGGERS = 0;
  localparam int unsigned CNT_RECORDS = 1;
  localparam int unsigned CNT_DROPPED = 2;
  localparam int unsigned CNT_OVERRUNS = 3;
  localparam int unsigned CNT_T0_MISSING = 4;
  localparam int unsigned CNT_DEFERRED = 5;
  localparam int unsigned CNT_INVALID = 6;
  localparam int unsigned CNT_SKEW = 7;
  localparam int unsigned CNT_NAV_STALE = 8;
  localparam int unsigned CNT_SATURATED = 9;
  localparam int unsigned COUNTERS = 10;

  // Register space below the table windows, in words
  localparam int unsigned REG_WORD_W = AXIL_ADDR_W - 3;

  logic                                    axil_map_write;
  logic [   REG_WORD_W-1:0]                axil_map_write_word;
  logic [  AXIL_DATA_W-1:0]                axil_map_write_data;
  logic [AXIL_DATA_W/8-1:0]                axil_map_write_strb;
  logic                                    map_axil_write_ok;
  logic [   REG_WORD_W-1:0]                axil_map_read_word;
  logic [  AXIL_DATA_W-1:0]                map_axil_read_data;
  logic                                    map_axil_read_ok;
  logic                                    map_axil_commit_busy;
  logic                                    map_axil_gain_swap;
  logic                                    axil_map_gain_written;
  logic                                    map_axil_decay_swap;
  logic                                    axil_map_decay_written;
  logic                                    map_counters_clear;
  logic [     COUNTERS-1:0][COUNTER_W-1:0] counters_map_value;
  logic [        SEQ_W-1:0]                counters_map_seq_next;
  logic                                    packer_map_busy;
  logic                                    packer_counters_record;
  logic                                    packer_counters_dropped;
  logic                                    packer_counters_nav_stale;
  logic                                    packer_counters_saturated;
  logic [     COUNTERS-1:0]                counter_event;

  always_comb begin
    counter_event                 = '0;
    counter_event[CNT_TRIGGERS]   = capture_regs_events.trig_accepted;
    counter_event[CNT_RECORDS]    = packer_counters_record;
    counter_event[CNT_DROPPED]    = packer_counters_dropped;
    counter_event[CNT_OVERRUNS]   = capture_regs_events.trig_overrun;
    counter_event[CNT_T0_MISSING] = capture_regs_events.t0_missing;
    counter_event[CNT_DEFERRED]   = capture_regs_events.deferred;
    counter_event[CNT_INVALID]    = capture_regs_events.sample_invalid;
    counter_event[CNT_SKEW]       = capture_regs_events.trig_skew;
    counter_event[CNT_NAV_STALE]  = packer_counters_nav_stale;
    counter_event[CNT_SATURATED]  = packer_counters_saturated;
  end

  slr_regs_counters #(
      .COUNTERS(COUNTERS)
  ) u_counters (
      .clk                  (clk),
      .rst_n                (rst_n),
      .counter_event        (counter_event),
      .map_counters_clear   (map_counters_clear),
      .capture_regs_accepted(capture_regs_events.trig_accepted),
      .capture_regs_overrun (capture_regs_events.trig_overrun),
      .counters_map_value   (counters_map_value),
      .counters_map_seq_next(counters_map_seq_next)
  );

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------

  slr_regs_axil #(
      .REG_WORD_W(REG_WORD_W)
  ) u_axil (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .axil_map_write        (axil_map_write),
      .axil_map_write_word   (axil_map_write_word),
      .axil_map_write_data   (axil_map_write_data),
      .axil_map_write_strb   (axil_map_write_strb),
      .map_axil_write_ok     (map_axil_write_ok),
      .axil_map_read_word    (axil_map_read_word),
      .map_axil_read_data    (map_axil_read_data),
      .map_axil_read_ok      (map_axil_read_ok),
      .map_axil_commit_busy  (map_axil_commit_busy),
      .map_axil_gain_swap    (map_axil_gain_swap),
      .axil_map_gain_written (axil_map_gain_written),
      .regs_gain_table_req   (regs_gain_table_req),
      .gain_regs_table_rsp   (gain_regs_table_rsp),
      .map_axil_decay_swap   (map_axil_decay_swap),
      .axil_map_decay_written(axil_map_decay_written),
      .regs_bottom_table_req (regs_bottom_table_req),
      .bottom_regs_table_rsp (bottom_regs_table_rsp)
  );

  // --------------------------------------------------------------------------
  // Register map, settings and commit
  // --------------------------------------------------------------------------

  slr_regs_map #(
      .REG_WORD_W(REG_WORD_W),
      .COUNTERS  (COUNTERS)
  ) u_map (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .axil_map_write             (axil_map_write),
      .axil_map_write_word        (axil_map_write_word),
      .axil_map_write_data        (axil_map_write_data),
      .axil_map_write_strb        (axil_map_write_strb),
      .map_axil_write_ok          (map_axil_write_ok),
      .axil_map_read_word         (axil_map_read_word),
      .map_axil_read_data         (map_axil_read_data),
      .map_axil_read_ok           (map_axil_read_ok),
      .counters_map_value         (counters_map_value),
      .counters_map_seq_next      (counters_map_seq_next),
      .map_counters_clear         (map_counters_clear),
      .axil_map_gain_written      (axil_map_gain_written),
      .axil_map_decay_written     (axil_map_decay_written),
      .map_axil_commit_busy       (map_axil_commit_busy),
      .map_axil_gain_swap         (map_axil_gain_swap),
      .map_axil_decay_swap        (map_axil_decay_swap),
      .regs_gain_table_bank       (regs_gain_table_bank),
      .regs_bottom_table_bank     (regs_bottom_table_bank),
      .regs_capture_enable        (regs_capture_enable),
      .regs_capture_commit_pending(regs_capture_commit_pending),
      .regs_capture_place_sw      (regs_capture_place_sw),
      .regs_capture_place_staged  (regs_capture_place_staged),
      .capture_regs_commit_step1  (capture_regs_commit_step1),
      .capture_regs_commit_step2  (capture_regs_commit_step2),
      .capture_regs_idle          (capture_regs_idle),
      .packer_map_busy            (packer_map_busy),
      .regs_proc                  (regs_proc),
      .regs_range_flush           (regs_range_flush)
  );

  // --------------------------------------------------------------------------
  // Record packer and output queue
  // --------------------------------------------------------------------------

  slr_regs_packer u_packer (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .capture_regs_gate_end    (capture_regs_gate_end),
      .capture_regs_shot        (capture_regs_shot),
      .capture_regs_overrun     (capture_regs_events.trig_overrun),
      .accum_regs_valid         (accum_regs_valid),
      .accum_regs_result        (accum_regs_result),
      .surf_regs_valid          (surf_regs_valid),
      .surf_regs_result         (surf_regs_result),
      .bottom_regs_valid        (bottom_regs_valid),
      .bottom_regs_result       (bottom_regs_result),
      .range_regs_valid         (range_regs_valid),
      .range_regs_result        (range_regs_result),
      .m_rec_tvalid             (m_rec_tvalid),
      .m_rec_tready             (m_rec_tready),
      .m_rec_tdata              (m_rec_tdata),
      .m_rec_tlast              (m_rec_tlast),
      .packer_map_busy          (packer_map_busy),
      .packer_counters_record   (packer_counters_record),
      .packer_counters_dropped  (packer_counters_dropped),
      .packer_counters_nav_stale(packer_counters_nav_stale),
      .packer_counters_saturated(packer_counters_saturated)
  );

endmodule
