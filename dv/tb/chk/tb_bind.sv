// ============================================================================
// tb_bind.sv : port checkers bound into the top level
// ============================================================================

bind slr_top tb_axil_chk u_tb_axil_chk (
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

bind slr_top tb_stream_chk #(
  .DATA_W(256),
  .NAME  ("m_rec")
) u_tb_rec_chk (
  .clk   (clk),
  .rst_n (rst_n),
  .tvalid(m_rec_tvalid),
  .tready(m_rec_tready),
  .tdata (m_rec_tdata),
  .tlast (m_rec_tlast)
);

bind slr_top tb_reset_chk u_tb_reset_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_axil_awready(s_axil_awready),
  .s_axil_wready (s_axil_wready),
  .s_axil_arready(s_axil_arready),
  .s_axil_bvalid (s_axil_bvalid),
  .s_axil_rvalid (s_axil_rvalid),
  .s_nav_tready  (s_nav_tready),
  .m_rec_tvalid  (m_rec_tvalid),
  .m_rec_tlast   (m_rec_tlast),
  .shot_seq_valid(shot_seq_valid)
);
