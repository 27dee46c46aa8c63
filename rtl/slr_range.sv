// ============================================================================
// slr_range.sv : nav matching, depth, offset and gate tracker
// ============================================================================

module slr_range
  import slr_pkg::*;
  import slr_range_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    // Only the group index and the tracker settings are read
    /* verilator lint_off UNUSEDSIGNAL */
    input proc_set_t regs_range_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      regs_range_flush,

    // Nav stream
    input  logic             s_nav_tvalid,
    output logic             s_nav_tready,
    input  logic [NAV_W-1:0] s_nav_tdata,

    // End of gate and results of the gate
    input logic           capture_range_gate_end,
    // Only the sequence number is read
    /* verilator lint_off UNUSEDSIGNAL */
    input shot_info_t     capture_range_shot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           accum_range_valid,
    input acc_result_t    accum_range_result,
    input logic           surf_range_valid,
    input surf_result_t   surf_range_result,
    input logic           bottom_range_valid,
    input bottom_result_t bottom_range_result,

    // Range result and tracker value
    output logic          range_regs_valid,
    output range_result_t range_regs_result,
    output track_t        range_capture_track
);

  // --------------------------------------------------------------------------
  // Gate settings
  // --------------------------------------------------------------------------

  // The active copy is stable from the gate opening to the next gate, which
  // opens after this gate's results are out. The copy taken at the end of
  // the gate keeps the unit's own inputs steady.
  typedef struct packed {
    logic [INDEX_W-1:0] group_index;
    logic [POS_W-1:0]   track_target;
    logic [DELAY_W-1:0] track_step;
    logic [HOLD_W-1:0]  track_hold;
  } gate_set_t;

  gate_set_t gate_set_q;

  always_ff @(posedge clk) begin
    if (capture_range_gate_end) begin
      gate_set_q.group_index  <= regs_range_settings.group_index;
      gate_set_q.track_target <= regs_range_settings.track_target;
      gate_set_q.track_step   <= regs_range_settings.track_step;
      gate_set_q.track_hold   <= regs_range_settings.track_hold;
    end
  end

  // --------------------------------------------------------------------------
  // Nav matching
  // --------------------------------------------------------------------------

  logic                     nav_snell_valid;
  logic signed [SINE_W-1:0] nav_snell_sine;
  logic                     nav_depth_stale;

  slr_range_nav u_nav (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_range_flush      (regs_range_flush),
      .s_nav_tvalid          (s_nav_tvalid),
      .s_nav_tready          (s_nav_tready),
      .s_nav_tdata           (s_nav_tdata),
      .capture_range_gate_end(capture_range_gate_end),
      .capture_nav_tag       (capture_range_shot.seq[TAG_W-1:0]),
      .nav_snell_valid       (nav_snell_valid),
      .nav_snell_sine        (nav_snell_sine),
      .nav_depth_stale       (nav_depth_stale)
  );

  // --------------------------------------------------------------------------
  // Snell terms and path constants
  // --------------------------------------------------------------------------

  // The index constant issues in the end-of-gate cycle, as the gate copy is
  // taken
  logic [INDEX_W-1:0] range_snell_index;

  assign range_snell_index = capture_range_gate_end ? regs_range_settings.group_index
                                                    : gate_set_q.group_index;

  logic [CONSTANT_QUOTIENT_W-1:0] snell_depth_quotient;
  logic [           REM_W-1:0] snell_depth_remainder;
  logic [     WATER_SIN_W-1:0] snell_depth_sin;
  logic [     WATER_COS_W-1:0] snell_depth_cos;
  logic                        snell_depth_negative;

  slr_range_snell u_snell (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .capture_range_gate_end(capture_range_gate_end),
      .range_snell_index     (range_snell_index),
      .nav_snell_valid       (nav_snell_valid),
      .nav_snell_sine        (nav_snell_sine),
      .snell_depth_quotient  (snell_depth_quotient),
      .snell_depth_remainder (snell_depth_remainder),
      .snell_depth_sin       (snell_depth_sin),
      .snell_depth_cos       (snell_depth_cos),
      .snell_depth_negative  (snell_depth_negative)
  );

  // --------------------------------------------------------------------------
  // Depth and offset
  // --------------------------------------------------------------------------

  slr_range_depth u_depth (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bottom_range_valid   (bottom_range_valid),
      .bottom_range_result  (bottom_range_result),
      .range_depth_index    (gate_set_q.group_index),
      .snell_depth_quotient (snell_depth_quotient),
      .snell_depth_remainder(snell_depth_remainder),
      .snell_depth_sin      (snell_depth_sin),
      .snell_depth_cos      (snell_depth_cos),
      .snell_depth_negative (snell_depth_negative),
      .nav_depth_stale      (nav_depth_stale),
      .range_regs_valid     (range_regs_valid),
      .range_regs_result    (range_regs_result)
  );

  // --------------------------------------------------------------------------
  // Gate tracker
  // --------------------------------------------------------------------------

  slr_range_track u_track (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .capture_range_gate_end(capture_range_gate_end),
      .accum_range_valid     (accum_range_valid),
      .accum_range_result    (accum_range_result),
      .surf_range_valid      (surf_range_valid),
      .surf_range_result     (surf_range_result),
      .range_track_target    (gate_set_q.track_target),
      .range_track_step      (gate_set_q.track_step),
      .range_track_hold      (gate_set_q.track_hold),
      .range_capture_track   (range_capture_track)
  );

endmodule
