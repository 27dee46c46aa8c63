// ============================================================================
// slr_spad_frame_ctrl.sv : shot framing, histogram close and bank states
// ============================================================================

module slr_spad_frame_ctrl
  import slr_spad_pkg::*;
#(
    localparam int unsigned BANKS = 2
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     frame_ctrl_start_s1,
    input  logic                                                     frame_ctrl_end_s1,
    input  logic                                                     frame_ctrl_enable_s1,
    input  logic                                                     frame_ctrl_enable_s2,
    input  logic               [TOD_W-1:0]                           frame_ctrl_tod_s1,
    input  spad_cfg_t                                                frame_ctrl_cfg_s1,
    input  logic               [BANKS-1:0][BEAMS-1:0][PREGATE_W-1:0] bin_ctrl_pregate,
    input  logic                                                     read_frame_done,
    input  logic                                                     read_frame_init_done,
    output logic                                                     ctrl_frame_shot_s1,
    output logic                                                     ctrl_frame_drop_s1,
    output logic                                                     ctrl_frame_idle_s1,
    output logic                                                     ctrl_frame_bank_s1,
    output logic               [BEAMS-1:0]                           ctrl_frame_mask_active,
    output logic               [BANKS-1:0]                           ctrl_bin_clear_s1,
    output logic                                                     ctrl_frame_count_shot_s1,
    output logic                                                     ctrl_frame_count_drop_s1,
    output logic                                                     ctrl_frame_pulse_error_s1,
    output spad_cfg_t          [BANKS-1:0]                           ctrl_frame_bank_cfg,
    output logic               [BANKS-1:0]                           ctrl_frame_bank_accum,
    output logic               [BANKS-1:0]                           ctrl_frame_bank_closed,
    output logic               [BANKS-1:0]                           ctrl_frame_bank_readout,
    output logic               [BANKS-1:0]                           ctrl_frame_bank_drained,
    output logic                                                     frame_regs_cfg_take,
    output spad_frame_status_t                                       frame_regs_status,
    output spad_hist_desc_t                                          frame_read_desc,
    output logic                                                     frame_read_desc_valid
);

  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  // Cycles already passed at the first cycle after the close, counted from
  // the port cycle of the closing shot end
  localparam logic [DRAIN_W-1:0] DRAIN_AFTER_END = DRAIN_W'(2);
  localparam logic [DRAIN_W-1:0] DRAIN_AFTER_IMPLICIT_END = DRAIN_W'(3);

  typedef enum logic [1:0] {
    BANK_FREE    = 2'd0,
    BANK_ACCUM   = 2'd1,
    BANK_CLOSED  = 2'd2,
    BANK_READOUT = 2'd3
  } bank_state_e;

  typedef struct packed {
    logic [SEQ_W-1:0]   seq_first;
    logic [TOD_W-1:0]   tod_first;
    logic [SHOTS_W-1:0] shots;
    logic [DROP_W-1:0]  dropped;
    logic               short_hist;
    spad_cfg_t          cfg;
  } hist_slot_t;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  bank_state_e               bank_state_q    [BANKS];
  logic        [DRAIN_W-1:0] drain_q         [BANKS];
  hist_slot_t                slot_q          [BANKS];
  logic                      older_q;
  logic                      shot_open_q;
  logic                      shot_accepted_q;
  logic        [  SEQ_W-1:0] seq_q;
  logic        [ DROP_W-1:0] dropped_q;
  logic        [  BEAMS-1:0] mask_active_q;

  logic        [  BANKS-1:0] bank_free;
  logic        [  BANKS-1:0] bank_accum;
  logic        [  BANKS-1:0] bank_closed;
  logic        [  BANKS-1:0] bank_readout;
  logic        [  BANKS-1:0] bank_drained;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_flags
    assign bank_free[bank]    = (bank_state_q[bank] == BANK_FREE);
    assign bank_accum[bank]   = (bank_state_q[bank] == BANK_ACCUM);
    assign bank_closed[bank]  = (bank_state_q[bank] == BANK_CLOSED);
    assign bank_readout[bank] = (bank_state_q[bank] == BANK_READOUT);
    assign bank_drained[bank] = (drain_q[bank] >= DRAIN_W'(DRAIN_CYCLES));
  end

  // --------------------------------------------------------------------------
  // Shot framing
  // --------------------------------------------------------------------------

  logic hist_open;
  logic hist_bank;
  logic start_live;
  logic end_open;
  logic end_implicit;
  logic end_stray;
  logic end_accepted;

  assign hist_open    = |bank_accum;
  assign hist_bank    = bank_accum[1];

  // A start while disabled still ends the open shot, but opens none, and
  // the events of its cycle then belong to no shot
  assign start_live   = frame_ctrl_start_s1 && frame_ctrl_enable_s1;
  assign end_open     = frame_ctrl_end_s1 && shot_open_q;
  assign end_implicit = frame_ctrl_start_s1 && shot_open_q && !frame_ctrl_end_s1;
  assign end_stray    = frame_ctrl_end_s1 && !shot_open_q && frame_ctrl_enable_s1;
  assign end_accepted = (end_open || end_implicit) && shot_accepted_q;

  // --------------------------------------------------------------------------
  // Histogram close
  // --------------------------------------------------------------------------

  logic [SHOTS_W-1:0] shots_left_q;
  logic [SHOTS_W-1:0] shots_next;
  logic               shots_full;
  logic               enable_at_end;
  logic               close_full;
  logic               close_at_end;
  logic               close_idle;
  logic               close;
  logic               close_short;

  assign shots_next    = slot_q[hist_bank].shots + 1'b1;
  assign shots_full    = (shots_left_q == '0);

  // An implicit end belongs to the previous cycle, so it sees ENABLE there
  assign enable_at_end = end_implicit ? frame_ctrl_enable_s2 : frame_ctrl_enable_s1;
  assign close_full    = end_accepted && shots_full;
  assign close_at_end  = end_accepted && !shots_full && !enable_at_end;
  assign close_idle    = hist_open && !shot_open_q && !start_live && !frame_ctrl_enable_s1;
  assign close         = close_full || close_at_end || close_idle;
  assign close_short   = close_at_end || close_idle;

  // --------------------------------------------------------------------------
  // Acceptance and open
  // --------------------------------------------------------------------------

  logic hist_open_after;
  logic accept;
  logic drop;
  logic open;
  logic open_bank;

  assign hist_open_after = hist_open && !close;
  assign accept = start_live && read_frame_init_done && (hist_open_after || (|bank_free));
  assign drop = start_live && !accept;
  assign open = accept && !hist_open_after;
  assign open_bank = !bank_free[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shot_open_q     <= 1'b0;
      shot_accepted_q <= 1'b0;
    end else if (start_live) begin
      shot_open_q     <= 1'b1;
      shot_accepted_q <= accept;
    end else if (end_open || end_implicit) begin
      shot_open_q     <= 1'b0;
      shot_accepted_q <= 1'b0;
    end
  end

  // Shot ends still to come after the next one, so that the close does not
  // wait for an increment and a compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shots_left_q <= '0;
    end else if (open) begin
      shots_left_q <= frame_ctrl_cfg_s1.shots - 1'b1;
    end else if (end_accepted && !shots_full) begin
      shots_left_q <= shots_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (start_live) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else if (open) begin
      dropped_q <= '0;
    end else if (drop && (dropped_q != '1)) begin
      dropped_q <= dropped_q + 1'b1;
    end
  end

  // Beam mask of the active settings, for events outside any histogram. No
  // histogram opens in a cycle whose events are counted with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_active_q <= '1;
    end else if (open) begin
      mask_active_q <= frame_ctrl_cfg_s1.beam_mask;
    end
  end

  // --------------------------------------------------------------------------
  // Events of this cycle
  // --------------------------------------------------------------------------

  logic shot_continues;

  assign shot_continues            = shot_open_q && !frame_ctrl_start_s1;

  assign ctrl_frame_shot_s1        = start_live ? accept : (shot_continues && shot_accepted_q);
  assign ctrl_frame_drop_s1        = start_live ? drop : (shot_continues && !shot_accepted_q);
  assign ctrl_frame_idle_s1        = frame_ctrl_enable_s1 && !start_live && !shot_open_q;
  assign ctrl_frame_bank_s1        = open ? open_bank : hist_bank;
  assign ctrl_frame_mask_active    = mask_active_q;

  assign ctrl_frame_count_shot_s1  = accept;
  assign ctrl_frame_count_drop_s1  = drop;
  assign ctrl_frame_pulse_error_s1 = end_implicit || end_stray;

  // The settings were sampled in the port cycle of the start and are taken
  // one cycle later, so the registers make active the copy offered in that
  // port cycle
  assign frame_regs_cfg_take       = open;

  // --------------------------------------------------------------------------
  // Handover
  // --------------------------------------------------------------------------

  logic hand_bank;
  logic hand;

  assign hand_bank = bank_closed[older_q] ? older_q : !older_q;
  assign hand      = bank_closed[hand_bank] && bank_drained[hand_bank] && !(|bank_readout);

  // Order of two closed histograms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= 1'b0;
    end else if (close) begin
      older_q <= bank_closed[!hist_bank] ? !hist_bank : hist_bank;
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic open_here;
    logic close_here;
    logic end_here;

    assign open_here  = open && (open_bank == 1'(bank));
    assign close_here = close && (hist_bank == 1'(bank));
    assign end_here   = end_accepted && (hist_bank == 1'(bank));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_state_q[bank] <= BANK_FREE;
      end else begin
        unique case (bank_state_q[bank])
          BANK_FREE: begin
            if (open_here) begin
              bank_state_q[bank] <= BANK_ACCUM;
            end
          end
          BANK_ACCUM: begin
            if (close_here) begin
              bank_state_q[bank] <= BANK_CLOSED;
            end
          end
          BANK_CLOSED: begin
            if (hand && (hand_bank == 1'(bank))) begin
              bank_state_q[bank] <= BANK_READOUT;
            end
          end
          BANK_READOUT: begin
            if (read_frame_done) begin
              bank_state_q[bank] <= BANK_FREE;
            end
          end
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_q[bank] <= '0;
      end else if (close_here) begin
        drain_q[bank] <= end_implicit ? DRAIN_AFTER_IMPLICIT_END : DRAIN_AFTER_END;
      end else if (bank_closed[bank] && !bank_drained[bank]) begin
        drain_q[bank] <= drain_q[bank] + 1'b1;
      end
    end

    // Histogram record
    always_ff @(posedge clk) begin
      if (open_here) begin
        slot_q[bank].seq_first  <= seq_q;
        slot_q[bank].tod_first  <= frame_ctrl_tod_s1;
        slot_q[bank].shots      <= '0;
        slot_q[bank].dropped    <= dropped_q;
        slot_q[bank].short_hist <= 1'b0;
        slot_q[bank].cfg        <= frame_ctrl_cfg_s1;
      end else begin
        if (end_here) begin
          slot_q[bank].shots <= shots_next;
        end
        if (close_here) begin
          slot_q[bank].short_hist <= close_short;
        end
      end
    end

    assign ctrl_frame_bank_cfg[bank] = slot_q[bank].cfg;
  end

  assign ctrl_bin_clear_s1[0]    = open && !open_bank;
  assign ctrl_bin_clear_s1[1]    = open && open_bank;

  assign ctrl_frame_bank_accum   = bank_accum;
  assign ctrl_frame_bank_closed  = bank_closed;
  assign ctrl_frame_bank_readout = bank_readout;
  assign ctrl_frame_bank_drained = bank_drained;

  // --------------------------------------------------------------------------
  // Descriptor and status
  // --------------------------------------------------------------------------

  always_comb begin
    frame_read_desc.bank       = hand_bank;
    frame_read_desc.seq_first  = slot_q[hand_bank].seq_first;
    frame_read_desc.tod_first  = slot_q[hand_bank].tod_first;
    frame_read_desc.shots      = slot_q[hand_bank].shots;
    frame_read_desc.dropped    = slot_q[hand_bank].dropped;
    frame_read_desc.short_hist = slot_q[hand_bank].short_hist;
    frame_read_desc.pregate    = bin_ctrl_pregate[hand_bank];
    frame_read_desc.cfg        = slot_q[hand_bank].cfg;
  end

  assign frame_read_desc_valid          = hand;

  assign frame_regs_status.shot_open    = shot_open_q;
  assign frame_regs_status.hist_open    = hist_open;
  assign frame_regs_status.hist_waiting = |bank_closed;
  assign frame_regs_status.readout_busy = |bank_readout;
  assign frame_regs_status.seq_next     = seq_q;

endmodule
