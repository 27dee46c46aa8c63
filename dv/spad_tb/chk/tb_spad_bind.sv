// ============================================================================
// tb_spad_bind.sv : checkers and raw monitor bound into slr_spad_top
// ============================================================================

// Every register answers in the cycle after its request (section 7.1)
bind slr_spad_top tb_axil_chk #(
  .ADDR_W      (tb_spad_pkg::ADDR_W),
  .DATA_W      (tb_spad_pkg::DATA_W),
  .EXACT_TIMING(1'b1)
) u_tb_axil_chk (.*);

// Section 6.1: tvalid held and the beat unchanged until taken
bind slr_spad_top tb_stream_chk #(
  .DATA_W     (slr_spad_pkg::HIST_DATA_W),
  .NAME       ("m_hist"),
  .SINGLE_BEAT(1'b0),
  .BEAT_KNOWN (1'b1)
) u_tb_stream_chk (
  .clk   (clk),
  .rst_n (rst_n),
  .tvalid(m_hist_tvalid),
  .tready(m_hist_tready),
  .tdata (m_hist_tdata),
  .tlast (m_hist_tlast)
);

// Section 3: every ready and valid of the ports is low in reset
bind slr_spad_top tb_reset_chk #(
  .WIDTH(6),
  .NAMES("s_axil_awready s_axil_wready s_axil_arready s_axil_bvalid s_axil_rvalid m_hist_tvalid")
) u_tb_reset_chk (
  .clk  (clk),
  .rst_n(rst_n),
  .quiet({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid,
          m_hist_tvalid})
);

// The checkers below and the raw monitor read interconnect signals that a
// flat netlist no longer has, so the gate-level run leaves them out and
// checks at the ports alone.
`ifndef SLR_GATE_LEVEL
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
`endif
