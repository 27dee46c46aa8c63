// ============================================================================
// tb_spad_bind.sv : checkers and raw monitor bound into slr_spad_top
// ============================================================================

bind slr_spad_top tb_spad_axil_chk u_tb_axil_chk (
  .clk           (clk),
  .rst_n         (rst_n),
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

bind slr_spad_top tb_spad_stream_chk u_tb_stream_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .m_hist_tvalid(m_hist_tvalid),
  .m_hist_tready(m_hist_tready),
  .m_hist_tdata (m_hist_tdata),
  .m_hist_tlast (m_hist_tlast)
);

bind slr_spad_top tb_spad_reset_chk u_tb_reset_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_axil_awready(s_axil_awready),
  .s_axil_wready (s_axil_wready),
  .s_axil_arready(s_axil_arready),
  .s_axil_bvalid (s_axil_bvalid),
  .s_axil_rvalid (s_axil_rvalid),
  .m_hist_tvalid (m_hist_tvalid)
);

bind slr_spad_top tb_spad_bank_chk u_tb_bank_chk (
  .clk                  (clk),
  .rst_sync_n           (rst_sync_n),
  .frame_hist_event     (frame_hist_event),
  .frame_read_desc      (frame_read_desc),
  .frame_read_desc_valid(frame_read_desc_valid),
  .read_frame_done      (read_frame_done),
  .read_frame_init_done (read_frame_init_done),
  .read_hist_rd_cmd     (read_hist_rd_cmd),
  .read_hist_clr_cmd    (read_hist_clr_cmd),
  .read_hist_init_clear (read_hist_init_clear)
);

bind slr_spad_top tb_spad_credit_chk u_tb_credit_chk (
  .clk             (clk),
  .rst_sync_n      (rst_sync_n),
  .read_pileup_item(read_pileup_item),
  .pack_read_credit(pack_read_credit)
);

bind slr_spad_top tb_spad_order_chk u_tb_order_chk (
  .clk                  (clk),
  .rst_sync_n           (rst_sync_n),
  .frame_read_desc      (frame_read_desc),
  .frame_read_desc_valid(frame_read_desc_valid),
  .pack_read_done       (pack_read_done),
  .m_hist_tvalid        (m_hist_tvalid),
  .m_hist_tready        (m_hist_tready),
  .m_hist_tdata         (m_hist_tdata),
  .m_hist_tlast         (m_hist_tlast)
);

bind slr_spad_top tb_spad_event_chk u_tb_event_chk (
  .clk                  (clk),
  .rst_sync_n           (rst_sync_n),
  .tdc_shot_start       (tdc_shot_start),
  .tdc_shot_end         (tdc_shot_end),
  .tdc_event_valid      (tdc_event_valid),
  .tdc_event_code       (tdc_event_code),
  .regs_frame_enable    (regs_frame_enable),
  .frame_hist_event     (frame_hist_event),
  .frame_read_desc      (frame_read_desc),
  .frame_read_desc_valid(frame_read_desc_valid)
);

bind slr_spad_top tb_spad_raw_mon u_tb_raw_mon (
  .clk             (clk),
  .rst_sync_n      (rst_sync_n),
  .read_pileup_item(read_pileup_item),
  .read_desc       (read_desc)
);
