// ============================================================================
// slr_top.sv : lidar waveform and ranging processor top level
// ============================================================================

module slr_top
  import slr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sample bus
    input logic [    CHANNELS-1:0][BEAT_SAMPLES-1:0][SAMPLE_W-1:0] adc_data,
    input logic [    CHANNELS-1:0]                                 adc_valid,
    input logic [    CHANNELS-1:0]                                 adc_trigger,
    input logic [BEAT_SAMPLES-1:0][    SAMPLE_W-1:0]               t0_data,
    input logic                                                    t0_valid,
    input logic [       TOD_W-1:0]                                 tod_time,

    // Shot sequence numbers
    output logic             shot_seq_valid,
    output logic [SEQ_W-1:0] shot_seq_number,

    // Nav stream
    input  logic             s_nav_tvalid,
    output logic             s_nav_tready,
    input  logic [NAV_W-1:0] s_nav_tdata,

    // Record stream
    output logic                m_rec_tvalid,
    input  logic                m_rec_tready,
    output logic [RECORD_W-1:0] m_rec_tdata,
    output logic                m_rec_tlast,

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

  logic                           regs_capture_enable;
  logic                           regs_capture_commit_pending;
  place_set_t                     regs_capture_place_sw;
  place_set_t                     regs_capture_place_staged;
  logic                           capture_regs_commit_step1;
  logic                           capture_regs_commit_step2;
  logic                           capture_regs_idle;
  track_t                         range_capture_track;

  logic                           capture_accum_valid;
  cap_beat_t                      capture_accum_beat;
  shot_desc_t                     capture_accum_desc;
  logic                           capture_regs_gate_end;
  shot_info_t                     capture_regs_shot;
  cap_events_t                    capture_regs_events;

  logic                           accum_gain_valid;
  acc_beat_t                      accum_gain_beat;
  acc_desc_t                      accum_gain_desc;
  logic                           accum_regs_valid;
  acc_result_t                    accum_regs_result;

  proc_set_t                      regs_proc;
  logic                           regs_gain_table_bank;
  table_req_t                     regs_gain_table_req;
  table_rsp_t                     gain_regs_table_rsp;

  logic                           gain_mfilt_valid;
  lane_beat_t                     gain_mfilt_beat;
  lane_desc_t                     gain_mfilt_desc;

  logic                           mfilt_surf_valid;
  filt_beat_t                     mfilt_surf_beat;
  lane_desc_t                     mfilt_surf_desc;

  logic                           surf_regs_valid;
  surf_result_t                   surf_regs_result;

  surf_start_t    [NUM_LANES-1:0] surf_bottom_start;
  logic                           regs_bottom_table_bank;
  table_req_t                     regs_bottom_table_req;
  table_rsp_t                     bottom_regs_table_rsp;
  logic                           bottom_regs_valid;
  bottom_result_t                 bottom_regs_result;

  logic                           range_regs_valid;
  range_result_t                  range_regs_result;
  logic                           regs_range_flush;

  // --------------------------------------------------------------------------
  // Capture
  // --------------------------------------------------------------------------

  slr_capture u_capture (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .adc_data                   (adc_data),
      .adc_valid                  (adc_valid),
      .adc_trigger                (adc_trigger),
      .t0_data                    (t0_data),
      .t0_valid                   (t0_valid),
      .tod_time                   (tod_time),
      .regs_capture_enable        (regs_capture_enable),
      .regs_capture_commit_pending(regs_capture_commit_pending),
      .regs_capture_place_sw      (regs_capture_place_sw),
      .regs_capture_place_staged  (regs_capture_place_staged),
      .capture_regs_commit_step1  (capture_regs_commit_step1),
      .capture_regs_commit_step2  (capture_regs_commit_step2),
      .capture_regs_idle          (capture_regs_idle),
      .range_capture_track        (range_capture_track),
      .capture_accum_valid        (capture_accum_valid),
      .capture_accum_beat         (capture_accum_beat),
      .capture_accum_desc         (capture_accum_desc),
      .capture_regs_gate_end      (capture_regs_gate_end),
      .capture_regs_shot          (capture_regs_shot),
      .capture_regs_events        (capture_regs_events),
      .shot_seq_valid             (shot_seq_valid),
      .shot_seq_number            (shot_seq_number)
  );

  // --------------------------------------------------------------------------
  // Accumulator
  // --------------------------------------------------------------------------

  slr_accum u_accum (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .capture_accum_valid(capture_accum_valid),
      .capture_accum_beat (capture_accum_beat),
      .capture_accum_desc (capture_accum_desc),
      .accum_gain_valid   (accum_gain_valid),
      .accum_gain_beat    (accum_gain_beat),
      .accum_gain_desc    (accum_gain_desc),
      .accum_regs_valid   (accum_regs_valid),
      .accum_regs_result  (accum_regs_result)
  );

  // --------------------------------------------------------------------------
  // Gain, filter, surface
  // --------------------------------------------------------------------------

  // Both lanes' samples of one beat, one copy for each filter phase
  localparam int unsigned PHASE_SAMPLE_W = NUM_LANES * BEAT_SAMPLES * LANE_W;

  logic [BEAT_SAMPLES-1:0][PHASE_SAMPLE_W-1:0] gain_mfilt_phase_sample;

  slr_gain u_gain (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .regs_gain_settings     (regs_proc),
      .regs_gain_table_bank   (regs_gain_table_bank),
      .regs_gain_table_req    (regs_gain_table_req),
      .gain_regs_table_rsp    (gain_regs_table_rsp),
      .accum_gain_valid       (accum_gain_valid),
      .accum_gain_beat        (accum_gain_beat),
      .accum_gain_desc        (accum_gain_desc),
      .gain_mfilt_valid       (gain_mfilt_valid),
      .gain_mfilt_beat        (gain_mfilt_beat),
      .gain_mfilt_desc        (gain_mfilt_desc),
      .gain_mfilt_phase_sample(gain_mfilt_phase_sample)
  );

  slr_mfilt u_mfilt (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .regs_mfilt_settings    (regs_proc),
      .gain_mfilt_valid       (gain_mfilt_valid),
      .gain_mfilt_beat        (gain_mfilt_beat),
      .gain_mfilt_desc        (gain_mfilt_desc),
      .gain_mfilt_phase_sample(gain_mfilt_phase_sample),
      .mfilt_surf_valid       (mfilt_surf_valid),
      .mfilt_surf_beat        (mfilt_surf_beat),
      .mfilt_surf_desc        (mfilt_surf_desc)
  );

  slr_surf u_surf (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .regs_surf_settings(regs_proc),
      .mfilt_surf_valid  (mfilt_surf_valid),
      .mfilt_surf_beat   (mfilt_surf_beat),
      .mfilt_surf_desc   (mfilt_surf_desc),
      .surf_regs_valid   (surf_regs_valid),
      .surf_regs_result  (surf_regs_result),
      .surf_bottom_start (surf_bottom_start)
  );

  // --------------------------------------------------------------------------
  // Bottom
  // --------------------------------------------------------------------------

  slr_bottom u_bottom (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_bottom_settings  (regs_proc),
      .regs_bottom_table_bank(regs_bottom_table_bank),
      .regs_bottom_table_req (regs_bottom_table_req),
      .bottom_regs_table_rsp (bottom_regs_table_rsp),
      .mfilt_bottom_valid    (mfilt_surf_valid),
      .mfilt_bottom_beat     (mfilt_surf_beat),
      .mfilt_bottom_desc     (mfilt_surf_desc),
      .surf_bottom_start     (surf_bottom_start),
      .surf_bottom_valid     (surf_regs_valid),
      .surf_bottom_result    (surf_regs_result),
      .bottom_regs_valid     (bottom_regs_valid),
      .bottom_regs_result    (bottom_regs_result)
  );

  // --------------------------------------------------------------------------
  // Nav, range, gate tracker
  // --------------------------------------------------------------------------

  slr_range u_range (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_range_settings   (regs_proc),
      .regs_range_flush      (regs_range_flush),
      .s_nav_tvalid          (s_nav_tvalid),
      .s_nav_tready          (s_nav_tready),
      .s_nav_tdata           (s_nav_tdata),
      .capture_range_gate_end(capture_regs_gate_end),
      .capture_range_shot    (capture_regs_shot),
      .accum_range_valid     (accum_regs_valid),
      .accum_range_result    (accum_regs_result),
      .surf_range_valid      (surf_regs_valid),
      .surf_range_result     (surf_regs_result),
      .bottom_range_valid    (bottom_regs_valid),
      .bottom_range_result   (bottom_regs_result),
      .range_regs_valid      (range_regs_valid),
      .range_regs_result     (range_regs_result),
      .range_capture_track   (range_capture_track)
  );

  // --------------------------------------------------------------------------
  // Registers, record packer, output queue
  // --------------------------------------------------------------------------

  slr_regs u_regs (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .s_axil_awaddr              (s_axil_awaddr),
      .s_axil_awvalid             (s_axil_awvalid),
      .s_axil_awready             (s_axil_awready),
      .s_axil_wdata               (s_axil_wdata),
      .s_axil_wstrb               (s_axil_wstrb),
      .s_axil_wvalid              (s_axil_wvalid),
      .s_axil_wready              (s_axil_wready),
      .s_axil_bresp               (s_axil_bresp),
      .s_axil_bvalid              (s_axil_bvalid),
      .s_axil_bready              (s_axil_bready),
      .s_axil_araddr              (s_axil_araddr),
      .s_axil_arvalid             (s_axil_arvalid),
      .s_axil_arready             (s_axil_arready),
      .s_axil_rdata               (s_axil_rdata),
      .s_axil_rresp               (s_axil_rresp),
      .s_axil_rvalid              (s_axil_rvalid),
      .s_axil_rready              (s_axil_rready),
      .m_rec_tvalid               (m_rec_tvalid),
      .m_rec_tready               (m_rec_tready),
      .m_rec_tdata                (m_rec_tdata),
      .m_rec_tlast                (m_rec_tlast),
      .regs_capture_enable        (regs_capture_enable),
      .regs_capture_commit_pending(regs_capture_commit_pending),
      .regs_capture_place_sw      (regs_capture_place_sw),
      .regs_capture_place_staged  (regs_capture_place_staged),
      .capture_regs_commit_step1  (capture_regs_commit_step1),
      .capture_regs_commit_step2  (capture_regs_commit_step2),
      .capture_regs_idle          (capture_regs_idle),
      .capture_regs_gate_end      (capture_regs_gate_end),
      .capture_regs_shot          (capture_regs_shot),
      .capture_regs_events        (capture_regs_events),
      .regs_proc                  (regs_proc),
      .regs_gain_table_bank       (regs_gain_table_bank),
      .regs_gain_table_req        (regs_gain_table_req),
      .gain_regs_table_rsp        (gain_regs_table_rsp),
      .accum_regs_valid           (accum_regs_valid),
      .accum_regs_result          (accum_regs_result),
      .surf_regs_valid            (surf_regs_valid),
      .surf_regs_result           (surf_regs_result),
      .regs_bottom_table_bank     (regs_bottom_table_bank),
      .regs_bottom_table_req      (regs_bottom_table_req),
      .bottom_regs_table_rsp      (bottom_regs_table_rsp),
      .bottom_regs_valid          (bottom_regs_valid),
      .bottom_regs_result         (bottom_regs_result),
      .range_regs_valid           (range_regs_valid),
      .range_regs_result          (range_regs_result),
      .regs_range_flush           (regs_range_flush)
  );

endmodule
