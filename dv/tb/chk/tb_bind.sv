// ============================================================================
// tb_bind.sv : port checkers bound into the top level
// ============================================================================

// Table windows answer within TABLE_RESPONSE_LIMIT cycles, not in the next
// cycle, so the exact timing rules stay off.
bind slr_top tb_axil_chk #(
  .ADDR_W      (tb_pkg::ADDR_W),
  .DATA_W      (tb_pkg::DATA_W),
  .EXACT_TIMING(1'b0)
) u_tb_axil_chk (.*);

// A record is always one beat
bind slr_top tb_stream_chk #(
  .DATA_W     (256),
  .NAME       ("m_rec"),
  .SINGLE_BEAT(1'b1),
  .BEAT_KNOWN (1'b0)
) u_tb_rec_chk (
  .clk   (clk),
  .rst_n (rst_n),
  .tvalid(m_rec_tvalid),
  .tready(m_rec_tready),
  .tdata (m_rec_tdata),
  .tlast (m_rec_tlast)
);

bind slr_top tb_reset_chk #(
  .WIDTH(8),
  .NAMES({"s_axil_awready s_axil_wready s_axil_arready s_axil_bvalid s_axil_rvalid ",
          "s_nav_tready m_rec_tvalid shot_seq_valid"})
) u_tb_reset_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .quiet({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid,
          s_nav_tready, m_rec_tvalid, shot_seq_valid})
);

bind slr_top tb_port_chk u_tb_port_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_nav_tready  (s_nav_tready),
  .m_rec_tlast   (m_rec_tlast),
  .shot_seq_valid(shot_seq_valid)
);
