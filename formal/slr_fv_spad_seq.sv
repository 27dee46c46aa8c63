// ============================================================================
// slr_fv_spad_seq.sv : shot sequence numbers of the SPAD frame unit
// ============================================================================

// The property relates each value of SEQ_NEXT to the one before it, with no
// counter of its own. The induction starts from any counter value, so the
// wrap from 2^32 - 1 to 0 is proved with every other step.
module slr_fv_spad_seq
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

  // Shot starts seen while enabled, one cycle after the port cycle, and the
  // number read out in the cycle before
  logic             start_q;
  logic             step_q;
  logic [SEQ_W-1:0] seq_last_q;
  logic             first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      step_q  <= 1'b0;
      first_q <= 1'b1;
    end else begin
      start_q <= tdc_shot_start && regs_frame_enable;
      step_q  <= start_q;
      first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    seq_last_q <= frame_regs_status.seq_next;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [SEQ_W-1:0] seq_next;

  assign seq_next = frame_regs_status.seq_next;

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Numbered from 0 after reset
      a_seq_reset : assert (!first_q || seq_next == '0);

      // Each shot start seen while enabled takes the next number, and
      // nothing else moves it
      a_seq_step : assert (first_q || seq_next == seq_last_q + SEQ_W'(step_q));

      // The wrap, written out
      a_seq_wrap : assert (first_q || !(step_q && seq_last_q == '1) || seq_next == '0);
    end
  end

endmodule
