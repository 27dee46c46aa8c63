// ============================================================================
// slr_fv_spad_framing.sv : framing errors of the SPAD frame unit
// ============================================================================

// The open shot is followed at the ports. A stray event counts only on a beam
// of the active settings, whose mask the frame unit holds, so that mask is
// taken from it.
module slr_fv_spad_framing
  import slr_spad_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event bus
    input logic                         tdc_shot_start,
    input logic                         tdc_shot_end,
    input logic [BEAMS-1:0]             tdc_event_valid,
    input logic [BEAMS-1:0][CODE_W-1:0] tdc_event_code,
    input logic [TOD_W-1:0]             tod_time,

    // Register unit and readout
    input logic      regs_frame_enable,
    input spad_cfg_t regs_frame_cfg,
    input logic      read_frame_done,
    input logic      read_frame_init_done
);

  logic started;

  slr_fv_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // --------------------------------------------------------------------------
  // Frame unit
  // --------------------------------------------------------------------------

  logic                           frame_regs_cfg_take;
  spad_frame_status_t             frame_regs_status;
  spad_frame_counts_t             frame_regs_counts;
  spad_bin_event_t    [BEAMS-1:0] frame_hist_event;
  spad_hist_desc_t                frame_read_desc;
  logic                           frame_read_desc_valid;

  slr_spad_frame u_frame (.*);

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------

  // Shot open at the ports: a start opens one only while enabled, and a start
  // without an end closes the open one
  logic open_q;
  logic open_qq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (tdc_shot_start) begin
      open_q <= regs_frame_enable;
    end else if (tdc_shot_end) begin
      open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_qq <= 1'b0;
    end else begin
      open_qq <= open_q;
    end
  end

  // Errors of each port cycle: a start that ends an open shot, an end with
  // no shot open while enabled, and events with no shot open while enabled
  logic pulse_error;
  logic no_shot;
  logic pulse_error_q;
  logic pulse_error_qq;
  logic no_shot_q;

  assign pulse_error = (tdc_shot_start && !tdc_shot_end && open_q)
      || (tdc_shot_end && !open_q && regs_frame_enable);
  assign no_shot = regs_frame_enable && !tdc_shot_start && !open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_error_q  <= 1'b0;
      pulse_error_qq <= 1'b0;
      no_shot_q      <= 1'b0;
    end else begin
      pulse_error_q  <= pulse_error;
      pulse_error_qq <= pulse_error_q;
      no_shot_q      <= no_shot;
    end
  end

  // The stray events are masked in the frame unit's first stage
  logic stray_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_error_q <= 1'b0;
    end else begin
      stray_error_q <= no_shot_q && |(u_frame.valid_s1 & u_frame.ctrl_frame_mask_active);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // One error for the pulses and one for the stray events of a cycle,
      // two cycles after the port cycle
      a_framing_count :
      assert (frame_regs_counts.framing_errors == 2'(pulse_error_qq) + 2'(stray_error_q));

      // Helper: the open shot at the ports and in the frame unit, one cycle
      // later
      h_shot_open : assert (u_frame.u_ctrl.shot_open_q == open_qq);
    end
  end

endmodule
