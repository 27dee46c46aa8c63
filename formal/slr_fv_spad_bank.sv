// ============================================================================
// slr_fv_spad_bank.sv : SPAD bank ownership, frame and histogram units
// ============================================================================

// The readout side is cut: its commands to the histogram units are free, and
// the bank freed pulse and the end of the clear after reset are assumed as
// the readout gives them.
module slr_fv_spad_bank
  import slr_spad_pkg::*;
  import slr_fv_spad_pkg::*;
#(
    localparam int unsigned BANKS = 2
) (
    input logic clk,
    input logic rst_n,

    // Event bus
    input logic                         tdc_shot_start,
    input logic                         tdc_shot_end,
    input logic [BEAMS-1:0]             tdc_event_valid,
    input logic [BEAMS-1:0][CODE_W-1:0] tdc_event_code,
    input logic [TOD_W-1:0]             tod_time,

    // Register unit
    input logic      regs_frame_enable,
    input spad_cfg_t regs_frame_cfg,

    // Readout
    input logic                             read_frame_done,
    input logic                             read_frame_init_done,
    input spad_word_cmd_t                   read_hist_rd_cmd,
    input spad_word_cmd_t                   read_hist_clr_cmd,
    input logic                             read_hist_init_clear,
    input logic           [WORD_ADDR_W-1:0] read_hist_init_word
);

  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  // Pipeline stages that carry an event's bank, from the second frame stage
  // to the bank write of the histogram unit, the first of them two cycles
  // after the frame unit's shot decision
  localparam int unsigned STAGES = 5;
  localparam int unsigned FIRST_STAGE = 2;

  logic started;

  slr_fv_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // --------------------------------------------------------------------------
  // Frame and histogram units
  // --------------------------------------------------------------------------

  logic                                       frame_regs_cfg_take;
  spad_frame_status_t                         frame_regs_status;
  spad_frame_counts_t                         frame_regs_counts;
  spad_bin_event_t    [BEAMS-1:0]             frame_hist_event;
  spad_hist_desc_t                            frame_read_desc;
  logic                                       frame_read_desc_valid;
  logic               [BEAMS-1:0][WORD_W-1:0] hist_read_data;

  slr_spad_frame u_frame (.*);

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_beam
    slr_spad_hist #(
        .BEAM(beam)
    ) u_hist (
        .clk                 (clk),
        .rst_n               (rst_n),
        .frame_hist_event    (frame_hist_event[beam]),
        .read_hist_rd_cmd    (read_hist_rd_cmd),
        .read_hist_clr_cmd   (read_hist_clr_cmd),
        .read_hist_init_clear(read_hist_init_clear),
        .read_hist_init_word (read_hist_init_word),
        .hist_read_data      (hist_read_data[beam])
    );
  end

  // --------------------------------------------------------------------------
  // Readout seen at the interface
  // --------------------------------------------------------------------------

  // A bank is under readout from the cycle after its handover to its freed
  // pulse
  logic busy_q;
  logic busy_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      busy_bank_q <= 1'b0;
    end else if (frame_read_desc_valid) begin
      busy_q      <= 1'b1;
      busy_bank_q <= frame_read_desc.bank;
    end else if (read_frame_done) begin
      busy_q <= 1'b0;
    end
  end

  // Banks owned by the readout in this cycle, the handover cycle included
  logic [BANKS-1:0] owned;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_owned
    assign owned[bank] = (frame_read_desc_valid && frame_read_desc.bank == 1'(bank))
        || (busy_q && busy_bank_q == 1'(bank));
  end

  // --------------------------------------------------------------------------
  // Assumptions: the readout's side
  // --------------------------------------------------------------------------

  // The bank freed pulse comes only for a bank under readout, and the clear
  // after reset runs until it ends, once
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= read_frame_init_done;
    end
  end

  always_comb begin
    if (started) begin
      assume (!read_frame_done || busy_q);
      assume (!init_done_q || read_frame_init_done);
      assume (read_hist_init_clear == !read_frame_init_done);
    end
  end

  // --------------------------------------------------------------------------
  // Assumptions: the register unit's settings
  // --------------------------------------------------------------------------

  // Settings keep the commit rules, as the register unit's proof shows
  always_comb begin
    if (started) begin
      assume (cfg_legal(regs_frame_cfg));
    end
  end

  // --------------------------------------------------------------------------
  // Histograms opened and not yet handed over
  // --------------------------------------------------------------------------

  logic [BANKS-1:0] opened_q;
  logic [BANKS-1:0] open_bank;

  assign open_bank = u_frame.ctrl_bin_clear_s1;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_opened
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        opened_q[bank] <= 1'b0;
      end else if (open_bank[bank]) begin
        opened_q[bank] <= 1'b1;
      end else if (frame_read_desc_valid && frame_read_desc.bank == 1'(bank)) begin
        opened_q[bank] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Events in flight
  // --------------------------------------------------------------------------

  logic [  BANKS-1:0] bank_accum;
  logic [  BANKS-1:0] bank_closed;
  logic [  BANKS-1:0] bank_readout;
  logic [DRAIN_W-1:0] drain        [BANKS];

  assign bank_accum   = u_frame.ctrl_frame_bank_accum;
  assign bank_closed  = u_frame.ctrl_frame_bank_closed;
  assign bank_readout = u_frame.ctrl_frame_bank_readout;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_drain
    assign drain[bank] = u_frame.u_ctrl.drain_q[bank];
  end

  // Each beam's stages, checked one by one
  logic [BEAMS-1:0][STAGES-1:0] beam_valid;
  logic [BEAMS-1:0][STAGES-1:0] beam_bank;
  logic [BEAMS-1:0][ BANKS-1:0] beam_write;

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_stage
    assign beam_valid[beam][0] = u_frame.valid_s2[beam];
    assign beam_bank[beam][0]  = u_frame.bank_s2;
    assign beam_valid[beam][1] = u_frame.g_bin[beam].u_bin.valid_s3;
    assign beam_bank[beam][1]  = u_frame.g_bin[beam].u_bin.bank_s3;
    assign beam_valid[beam][2] = frame_hist_event[beam].valid;
    assign beam_bank[beam][2]  = frame_hist_event[beam].bank;
    assign beam_valid[beam][3] = g_beam[beam].u_hist.rmw_valid_s1;
    assign beam_bank[beam][3]  = g_beam[beam].u_hist.rmw_bank_s1;
    assign beam_valid[beam][4] = g_beam[beam].u_hist.rmw_valid_s2;
    assign beam_bank[beam][4]  = g_beam[beam].u_hist.rmw_bank_s2;
    assign beam_write[beam]    = g_beam[beam].u_hist.rmw_write;
  end

  // An event in flight belongs to an accumulating bank, or to a closed one
  // whose drain count has not passed the event's stage
  function automatic logic in_flight_ok(input logic bank, input int stage);
    return bank_accum[bank] || (bank_closed[bank] && int'(drain[bank]) <= FIRST_STAGE + stage);
  endfunction

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // No handover while a bank is under readout, and each histogram is
      // handed over once
      a_handover_idle : assert (!frame_read_desc_valid || !busy_q);
      a_handover_once : assert (!frame_read_desc_valid || opened_q[frame_read_desc.bank]);

      // A handover comes after the clear after reset, with settings that keep
      // the commit rules
      a_handover_cleared : assert (!frame_read_desc_valid || read_frame_init_done);
      a_handover_settings : assert (!frame_read_desc_valid || cfg_legal(frame_read_desc.cfg));

      // Helpers: one histogram open, and an accepted shot belongs to it
      h_one_accum : assert (!(&bank_accum));
      h_accepted_open :
      assert (!u_frame.u_ctrl.shot_accepted_q || (u_frame.u_ctrl.shot_open_q && |bank_accum));
    end
  end

  // Helpers: bank states against the interface
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        h_readout : assert (bank_readout[bank] == (busy_q && busy_bank_q == 1'(bank)));
        h_opened : assert (opened_q[bank] == (bank_accum[bank] || bank_closed[bank]));
        h_cleared : assert (!opened_q[bank] || init_done_q);
        h_settings : assert (!opened_q[bank] || cfg_legal(u_frame.u_ctrl.slot_q[bank].cfg));
      end
    end
  end

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_beam_check
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          // No event enters or updates a bank owned by the readout
          a_event_not_owned :
          assert (!(frame_hist_event[beam].valid && frame_hist_event[beam].bank == 1'(bank))
                  || !owned[bank]);
          a_write_not_owned : assert (!beam_write[beam][bank] || !owned[bank]);

          // Nor while the banks are cleared after reset
          a_event_not_clearing :
          assert (!(frame_hist_event[beam].valid && frame_hist_event[beam].bank == 1'(bank))
                  || !read_hist_init_clear);
          a_write_not_clearing : assert (!beam_write[beam][bank] || !read_hist_init_clear);
        end
      end
    end

    // Helpers: events in flight
    for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          h_in_flight :
          assert (!beam_valid[beam][stage] || in_flight_ok(beam_bank[beam][stage], stage));
          h_in_flight_cleared : assert (!beam_valid[beam][stage] || init_done_q);
        end
      end
    end
  end

endmodule
