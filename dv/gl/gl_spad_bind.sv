// ============================================================================
// gl_spad_bind.sv : gate-level checker bound into the SPAD netlist top
// ============================================================================

bind slr_spad_top gl_known_chk #(
  .WIDTH(7),
  .NAMES({"s_axil_awready s_axil_wready s_axil_arready s_axil_bvalid s_axil_rvalid ",
          "m_hist_tvalid m_hist_tlast"})
) u_gl_known_chk (
  .clk    (clk),
  .rst_n  (rst_n),
  .control({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid,
            m_hist_tvalid, m_hist_tlast})
);
