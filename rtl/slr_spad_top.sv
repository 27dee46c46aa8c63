// ============================================================================
// slr_spad_top.sv : SPAD histogrammer with pile-up correction, top level
// ============================================================================

module slr_spad_top
  import slr_spad_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TDC event bus
    input logic                             tdc_shot_start,
    input logic                             tdc_shot_end,
    input logic [BEAMS-1:0]                 tdc_event_valid,
    input logic [BEAMS-1:0][    CODE_W-1:0] tdc_event_code,
    input logic [             TOD_W-1:0]    tod_time,

    // Histogram stream
    output logic                   m_hist_tvalid,
    input  logic                   m_hist_tready,
    output logic [HIST_DATA_W-1:0] m_hist_tdata,
    output logic                   m_hist_tlast,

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
    input  logic                     s_axil_rready
);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  logic rst_sync_n;

  slr_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------

  logic                                regs_frame_enable;
  spad_cfg_t                           regs_frame_cfg;
  logic                                frame_regs_cfg_take;
  spad_frame_status_t                  frame_regs_status;
  spad_frame_counts_t                  frame_regs_counts;

  spad_bin_event_t    [     BEAMS-1:0] frame_hist_event;
  spad_hist_desc_t                     frame_read_desc;
  logic                                frame_read_desc_valid;
  logic                                read_frame_done;
  logic                                read_frame_init_done;
  logic                                read_regs_clearing;

  spad_word_cmd_t                      read_hist_rd_cmd;
  spad_word_cmd_t                      read_hist_clr_cmd;
  logic                                read_hist_init_clear;
  logic               [WORD_ADDR_W-1:0] read_hist_init_word;
  logic               [     BEAMS-1:0][WORD_W-1:0] hist_read_data;

  spad_hist_desc_t                     read_desc;
  spad_raw_item_t                      read_pileup_item;
  spad_corr_item_t                     pileup_pack_item;
  spad_pileup_counts_t                 pileup_regs_counts;
  logic                                pack_read_credit;
  logic                                pack_read_done;
  logic                                pack_regs_hist_sent;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  slr_spad_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .regs_frame_enable  (regs_frame_enable),
      .regs_frame_cfg     (regs_frame_cfg),
      .frame_regs_cfg_take(frame_regs_cfg_take),
      .frame_regs_status  (frame_regs_status),
      .frame_regs_counts  (frame_regs_counts),
      .read_regs_clearing (read_regs_clearing),
      .pileup_regs_counts (pileup_regs_counts),
      .pack_regs_hist_sent(pack_regs_hist_sent)
  );

  // --------------------------------------------------------------------------
  // Shot framing and binning
  // --------------------------------------------------------------------------

  slr_spad_frame u_frame (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .tdc_shot_start       (tdc_shot_start),
      .tdc_shot_end         (tdc_shot_end),
      .tdc_event_valid      (tdc_event_valid),
      .tdc_event_code       (tdc_event_code),
      .tod_time             (tod_time),
      .regs_frame_enable    (regs_frame_enable),
      .regs_frame_cfg       (regs_frame_cfg),
      .frame_regs_cfg_take  (frame_regs_cfg_take),
      .frame_regs_status    (frame_regs_status),
      .frame_regs_counts    (frame_regs_counts),
      .frame_hist_event     (frame_hist_event),
      .frame_read_desc      (frame_read_desc),
      .frame_read_desc_valid(frame_read_desc_valid),
      .read_frame_done      (read_frame_done),
      .read_frame_init_done (read_frame_init_done)
  );

  // --------------------------------------------------------------------------
  // Histogram memories
  // --------------------------------------------------------------------------

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_beam
    slr_spad_hist #(
        .BEAM(beam)
    ) u_hist (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .frame_hist_event    (frame_hist_event[beam]),
        .read_hist_rd_cmd    (read_hist_rd_cmd),
        .read_hist_clr_cmd   (read_hist_clr_cmd),
        .read_hist_init_clear(read_hist_init_clear),
        .read_hist_init_word (read_hist_init_word),
        .hist_read_data      (hist_read_data[beam])
    );
  end

  // --------------------------------------------------------------------------
  // Readout and clear
  // --------------------------------------------------------------------------

  slr_spad_read u_read (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .frame_read_desc      (frame_read_desc),
      .frame_read_desc_valid(frame_read_desc_valid),
      .read_frame_done      (read_frame_done),
      .read_frame_init_done (read_frame_init_done),
      .read_regs_clearing   (read_regs_clearing),
      .read_hist_rd_cmd     (read_hist_rd_cmd),
      .read_hist_clr_cmd    (read_hist_clr_cmd),
      .read_hist_init_clear (read_hist_init_clear),
      .read_hist_init_word  (read_hist_init_word),
      .hist_read_data       (hist_read_data),
      .read_desc            (read_desc),
      .read_pileup_item     (read_pileup_item),
      .pack_read_credit     (pack_read_credit),
      .pack_read_done       (pack_read_done)
  );

  // --------------------------------------------------------------------------
  // Pile-up correction
  // --------------------------------------------------------------------------

  slr_spad_pileup u_pileup (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .read_desc         (read_desc),
      .read_pileup_item  (read_pileup_item),
      .pileup_pack_item  (pileup_pack_item),
      .pileup_regs_counts(pileup_regs_counts)
  );

  // --------------------------------------------------------------------------
  // Packer and output queue
  // --------------------------------------------------------------------------

  slr_spad_pack u_pack (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .read_desc          (read_desc),
      .pileup_pack_item   (pileup_pack_item),
      .pack_read_credit   (pack_read_credit),
      .pack_read_done     (pack_read_done),
      .pack_regs_hist_sent(pack_regs_hist_sent),
      .m_hist_tvalid      (m_hist_tvalid),
      .m_hist_tready      (m_hist_tready),
      .m_hist_tdata       (m_hist_tdata),
      .m_hist_tlast       (m_hist_tlast)
  );

endmodule
