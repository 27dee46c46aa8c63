// ============================================================================
// gl_bind.sv : gate-level checker bound into the netlist top
// ============================================================================

bind slr_top gl_known_chk #(
  .WIDTH(9),
  .NAMES({"s_axil_awready s_axil_wready s_axil_arready s_axil_bvalid s_axil_rvalid ",
          "s_nav_tready m_rec_tvalid m_rec_tlast shot_seq_valid"})
) u_gl_known_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .control({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid,
            s_nav_tready, m_rec_tvalid, m_rec_tlast, shot_seq_valid})
);
