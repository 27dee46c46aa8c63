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
  // The stage of frame_hist_event, where the histogram unit reads the bank
  localparam int unsigned UPDATE_STAGE = 2;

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

  // The number that the opening shot start takes is SEQ_NEXT in the cycle of
  // the frame unit's decision
  logic [BANKS-1:0]            opened_q;
  logic [BANKS-1:0]            open_bank;
  logic [BANKS-1:0][SEQ_W-1:0] first_seq_q;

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

    always_ff @(posedge clk) begin
      if (open_bank[bank]) begin
        first_seq_q[bank] <= frame_regs_status.seq_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Drain of each closed histogram, from the ports
  // --------------------------------------------------------------------------

  // Shot open at the ports. A start without an end that meets an open shot
  // ends it in the port cycle before, so that histogram's closing shot end
  // lies one cycle earlier.
  logic port_open_q;
  logic port_open_qq;
  logic implicit_end;
  logic implicit_end_q;
  logic implicit_end_qq;

  assign implicit_end = tdc_shot_start && !tdc_shot_end && port_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q     <= 1'b0;
      port_open_qq    <= 1'b0;
      implicit_end_q  <= 1'b0;
      implicit_end_qq <= 1'b0;
    end else begin
      if (tdc_shot_start) begin
        port_open_q <= regs_frame_enable;
      end else if (tdc_shot_end) begin
        port_open_q <= 1'b0;
      end
      port_open_qq    <= port_open_q;
      implicit_end_q  <= implicit_end;
      implicit_end_qq <= implicit_end_q;
    end
  end

  // Cycles passed since the port cycle of each closed histogram's closing
  // shot end, or of the cycle that closed it with no shot open, counted up
  // to DRAIN_CYCLES. A bank is seen closed two cycles after that port cycle,
  // or three after an implicit end.
  localparam logic [DRAIN_W-1:0] SEEN_AFTER_END = DRAIN_W'(2);

  logic [BANKS-1:0]              closed_last_q;
  logic [BANKS-1:0]              closed_now;
  logic [BANKS-1:0][DRAIN_W-1:0] passed;
  logic [BANKS-1:0][DRAIN_W-1:0] passed_q;
  logic [BANKS-1:0]              due;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_passed
    assign closed_now[bank] = u_frame.ctrl_frame_bank_closed[bank] && !closed_last_q[bank];
    assign passed[bank] = closed_now[bank] ? SEEN_AFTER_END + DRAIN_W'(implicit_end_qq)
                                           : passed_q[bank];
    assign due[bank] = u_frame.ctrl_frame_bank_closed[bank]
        && passed[bank] >= DRAIN_W'(DRAIN_CYCLES);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        closed_last_q[bank] <= 1'b0;
        passed_q[bank]      <= '0;
      end else begin
        closed_last_q[bank] <= u_frame.ctrl_frame_bank_closed[bank];
        if (passed[bank] < DRAIN_W'(DRAIN_CYCLES)) begin
          passed_q[bank] <= passed[bank] + 1'b1;
        end else begin
          passed_q[bank] <= passed[bank];
        end
      end
    end
  end

  // The bank that closed first, while both are closed
  logic older;
  logic older_q;

  always_comb begin
    if (closed_now[0]) begin
      older = u_frame.ctrl_frame_bank_closed[1];
    end else if (closed_now[1]) begin
      older = !u_frame.ctrl_frame_bank_closed[0];
    end else begin
      older = older_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= 1'b0;
    end else begin
      older_q <= older;
    end
  end

  // The histogram that is due: the first closed, drained, with no bank under
  // readout
  logic due_bank;
  logic due_any;

  assign due_bank = (u_frame.ctrl_frame_bank_closed[0] && u_frame.ctrl_frame_bank_closed[1])
      ? older : u_frame.ctrl_frame_bank_closed[1];
  assign due_any = due[due_bank] && !busy_q;

  // --------------------------------------------------------------------------
  // Events in flight
  // --------------------------------------------------------------------------

  logic [  BANKS-1:0] bank_accum;
  logic [  BANKS-1:0] bank_closed;
  logic [  BANKS-1:0] bank_readout;
  logic [DRAIN_W-1:0] drain        [BANKS];
  logic               shot_open;

  assign shot_open    = u_frame.u_ctrl.shot_open_q;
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

      // A closed histogram is handed over in the first cycle in which it has
      // drained and no bank is under readout, in the order of closing
      a_handover_due : assert (frame_read_desc_valid == due_any);
      a_handover_bank : assert (!frame_read_desc_valid || frame_read_desc.bank == due_bank);

      // Helpers: drain and order against the frame unit
      h_port_open : assert (shot_open == port_open_qq);
      h_older : assert (!(&bank_closed) || older == u_frame.u_ctrl.older_q);

      // A handed histogram carries the number of its first shot and its true
      // shot count, short exactly when that is below SHOTS
      a_handover_first :
      assert (!frame_read_desc_valid
              || frame_read_desc.seq_first == first_seq_q[frame_read_desc.bank]);
      a_handover_shots :
      assert (!frame_read_desc_valid || (frame_read_desc.shots != '0
                                         && frame_read_desc.shots <= frame_read_desc.cfg.shots
                                         && frame_read_desc.short_hist
                                            == (frame_read_desc.shots != frame_read_desc.cfg.shots)));

      // Helpers: one histogram open, an accepted shot belongs to it, and a
      // dropped one is open only while no histogram is
      h_one_accum : assert (!(&bank_accum));
      h_accepted_open : assert (!u_frame.u_ctrl.shot_accepted_q || (shot_open && |bank_accum));
      h_dropped_alone : assert (!shot_open || u_frame.u_ctrl.shot_accepted_q || !(|bank_accum));
    end
  end

  // Helpers: bank states against the interface, and the record of each
  // histogram
  logic      [  BANKS-1:0][SHOTS_W-1:0] slot_shots;
  logic      [  BANKS-1:0]              slot_short;
  logic      [  BANKS-1:0][  SEQ_W-1:0] slot_first;
  spad_cfg_t [  BANKS-1:0]              slot_cfg;
  logic      [SHOTS_W-1:0]              shots_left;

  assign shots_left = u_frame.u_ctrl.shots_left_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    assign slot_shots[bank] = u_frame.u_ctrl.slot_q[bank].shots;
    assign slot_short[bank] = u_frame.u_ctrl.slot_q[bank].short_hist;
    assign slot_first[bank] = u_frame.u_ctrl.slot_q[bank].seq_first;
    assign slot_cfg[bank]   = u_frame.u_ctrl.slot_q[bank].cfg;

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        h_readout : assert (bank_readout[bank] == (busy_q && busy_bank_q == 1'(bank)));
        h_opened : assert (opened_q[bank] == (bank_accum[bank] || bank_closed[bank]));
        h_cleared : assert (!opened_q[bank] || init_done_q);
        h_settings : assert (!opened_q[bank] || cfg_legal(slot_cfg[bank]));
        h_first : assert (!opened_q[bank] || slot_first[bank] == first_seq_q[bank]);
        h_passed : assert (!bank_closed[bank] || passed[bank] == drain[bank]);

        // An open histogram has fewer than SHOTS shots, the rest still to
        // come, and one at least once its first shot has ended
        h_accum_shots :
        assert (!bank_accum[bank] || (!slot_short[bank] && slot_shots[bank] < slot_cfg[bank].shots
            && int'(slot_shots[bank]) + int'(shots_left) + 1 == int'(slot_cfg[bank].shots)
            && (shot_open || slot_shots[bank] != '0)));
        h_closed_shots :
        assert (!bank_closed[bank] || (slot_shots[bank] != '0
            && slot_shots[bank] <= slot_cfg[bank].shots
            && slot_short[bank] == (slot_shots[bank] != slot_cfg[bank].shots)));
      end
    end
  end

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_beam_check
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          // No update writes a bank owned by the readout, nor one being
          // cleared after reset
          a_write_not_owned : assert (!beam_write[beam][bank] || !owned[bank]);
          a_write_not_clearing : assert (!beam_write[beam][bank] || !read_hist_init_clear);
        end
      end
    end

    for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          // Nor is any event of the histogram unit's pipeline, from its bank
          // read to its bank write, in such a bank
          if (stage >= UPDATE_STAGE) begin
            a_update_not_owned :
            assert (!beam_valid[beam][stage] || !owned[beam_bank[beam][stage]]);
            a_update_not_clearing : assert (!beam_valid[beam][stage] || !read_hist_init_clear);
          end

          // Helpers: events in flight
          h_in_flight :
          assert (!beam_valid[beam][stage] || in_flight_ok(beam_bank[beam][stage], stage));
          h_in_flight_cleared : assert (!beam_valid[beam][stage] || init_done_q);
        end
      end
    end
  end

endmodule
