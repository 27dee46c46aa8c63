// ============================================================================
// slr_spad_frame_chk.sv : bound assertions for slr_spad_frame
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */

module slr_spad_frame_chk
  import slr_spad_pkg::*;
#(
    localparam int unsigned BANKS = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        tdc_shot_start,
    input logic                        tdc_shot_end,
    input spad_bin_event_t [BEAMS-1:0] frame_hist_event,
    /* verilator lint_off UNUSEDSIGNAL */
    input spad_hist_desc_t             frame_read_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        frame_read_desc_valid,
    input logic                        frame_regs_cfg_take,
    input logic                        read_frame_done,
    input logic            [BANKS-1:0] ctrl_frame_bank_accum,
    input logic            [BANKS-1:0] ctrl_frame_bank_closed,
    input logic            [BANKS-1:0] ctrl_frame_bank_readout,
    input logic            [BANKS-1:0] ctrl_frame_bank_drained
);

  // Cycles from the port to frame_hist_event
  localparam int unsigned EVENT_LATENCY = 4;
  localparam int unsigned SINCE_W = $clog2(DRAIN_CYCLES + 1);

  // Failure count, read by testbenches
  int unsigned failures = 0;

  // --------------------------------------------------------------------------
  // Readout seen at the interface
  // --------------------------------------------------------------------------

  logic readout_busy_q;
  logic readout_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_busy_q <= 1'b0;
      readout_bank_q <= 1'b0;
    end else if (frame_read_desc_valid) begin
      readout_busy_q <= 1'b1;
      readout_bank_q <= frame_read_desc.bank;
    end else if (read_frame_done) begin
      readout_busy_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Bank states
  // --------------------------------------------------------------------------

  a_one_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(&(ctrl_frame_bank_closed & ctrl_frame_bank_drained)))
  else begin
    failures++;
    $error("slr_spad_frame: two drained histograms wait");
  end

  a_one_accumulating :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctrl_frame_bank_accum))
  else begin
    failures++;
    $error("slr_spad_frame: both banks accumulate");
  end

  a_one_readout :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctrl_frame_bank_readout))
  else begin
    failures++;
    $error("slr_spad_frame: both banks under readout");
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_state_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {ctrl_frame_bank_accum[bank], ctrl_frame_bank_closed[bank], ctrl_frame_bank_readout[bank]}
    ))
    else begin
      failures++;
      $error("slr_spad_frame: bank %0d in two states", bank);
    end

    a_readout_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctrl_frame_bank_readout[bank] == (readout_busy_q && (readout_bank_q == 1'(bank))))
    else begin
      failures++;
      $error("slr_spad_frame: bank %0d readout state differs from the handovers", bank);
    end
  end

  a_accumulating_not_readout :
  assert property (@(posedge clk) disable iff (!rst_n)
      readout_busy_q |-> !ctrl_frame_bank_accum[readout_bank_q])
  else begin
    failures++;
    $error("slr_spad_frame: bank %0d accumulates under readout", readout_bank_q);
  end

  // --------------------------------------------------------------------------
  // Handover
  // --------------------------------------------------------------------------

  // Cycles since each bank closed and since its last event, both saturating
  logic [BANKS-1:0][SINCE_W-1:0] since_close_q;
  logic [BANKS-1:0][SINCE_W-1:0] since_event_q;
  logic [BANKS-1:0]              close_implicit_q;
  logic [BANKS-1:0][SINCE_W-1:0] drain_least;
  logic                          start_alone_q;

  // A start without an end ends the open shot in the port cycle before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_alone_q <= 1'b0;
    end else begin
      start_alone_q <= tdc_shot_start && !tdc_shot_end;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_since
    logic event_here;

    always_comb begin
      event_here = 1'b0;
      for (int beam = 0; beam < BEAMS; beam++) begin
        if (frame_hist_event[beam].valid && (frame_hist_event[beam].bank == 1'(bank))) begin
          event_here = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_close_q[bank]    <= SINCE_W'(DRAIN_CYCLES);
        since_event_q[bank]    <= SINCE_W'(DRAIN_CYCLES);
        close_implicit_q[bank] <= 1'b0;
      end else begin
        if (ctrl_frame_bank_accum[bank]) begin
          since_close_q[bank]    <= '0;
          close_implicit_q[bank] <= start_alone_q;
        end else if (since_close_q[bank] != SINCE_W'(DRAIN_CYCLES)) begin
          since_close_q[bank] <= since_close_q[bank] + 1'b1;
        end
        if (event_here) begin
          since_event_q[bank] <= '0;
        end else if (since_event_q[bank] != SINCE_W'(DRAIN_CYCLES)) begin
          since_event_q[bank] <= since_event_q[bank] + 1'b1;
        end
      end
    end

    // The close is decided one cycle after the port cycle of its shot end,
    // or two after an implicit end
    assign drain_least[bank] = SINCE_W'(DRAIN_CYCLES - 2) - SINCE_W'(close_implicit_q[bank]);
  end

  a_handover_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_read_desc_valid |->
      since_close_q[frame_read_desc.bank] >= drain_least[frame_read_desc.bank]
      && since_event_q[frame_read_desc.bank] >= SINCE_W'(DRAIN_CYCLES - EVENT_LATENCY - 1))
  else begin
    failures++;
    $error("slr_spad_frame: bank %0d handed over %0d cycles after its close, %0d after its event",
           $sampled(frame_read_desc.bank), $sampled(since_close_q[frame_read_desc.bank]),
           $sampled(since_event_q[frame_read_desc.bank]));
  end

  a_handover_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_read_desc_valid |-> ctrl_frame_bank_closed[frame_read_desc.bank]
      && ctrl_frame_bank_drained[frame_read_desc.bank])
  else begin
    failures++;
    $error("slr_spad_frame: bank %0d handed over before it closed and drained",
           frame_read_desc.bank);
  end

  a_handover_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frame_read_desc_valid |-> !readout_busy_q)
  else begin
    failures++;
    $error("slr_spad_frame: handover while bank %0d is under readout", readout_bank_q);
  end

  // The descriptor is valid for one cycle, so it is stable while valid
  a_handover_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) frame_read_desc_valid |=> !frame_read_desc_valid)
  else begin
    failures++;
    $error("slr_spad_frame: descriptor valid for two cycles");
  end

  a_descriptor_shots :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_read_desc_valid |-> frame_read_desc.shots != '0
      && frame_read_desc.shots <= frame_read_desc.cfg.shots
      && frame_read_desc.short_hist == (frame_read_desc.shots != frame_read_desc.cfg.shots))
  else begin
    failures++;
    $error("slr_spad_frame: %0d shots of %0d with short %0b", frame_read_desc.shots,
           frame_read_desc.cfg.shots, frame_read_desc.short_hist);
  end

  a_done_under_readout :
  assert property (@(posedge clk) disable iff (!rst_n) read_frame_done |-> readout_busy_q)
  else begin
    failures++;
    $error("slr_spad_frame: bank freed with no readout");
  end

  a_take_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_regs_cfg_take |=> |ctrl_frame_bank_accum)
  else begin
    failures++;
    $error("slr_spad_frame: settings taken without a histogram opening");
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_event
    a_event_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_hist_event[beam].valid |->
        ctrl_frame_bank_accum[frame_hist_event[beam].bank]
        || ctrl_frame_bank_closed[frame_hist_event[beam].bank])
    else begin
      failures++;
      $error("slr_spad_frame: beam %0d event for bank %0d, neither accumulating nor draining",
             beam, frame_hist_event[beam].bank);
    end

    a_event_not_readout :
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_hist_event[beam].valid && readout_busy_q |->
        frame_hist_event[beam].bank != readout_bank_q)
    else begin
      failures++;
      $error("slr_spad_frame: beam %0d event for bank %0d under readout", beam, readout_bank_q);
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  c_two_closed :
  cover property (@(posedge clk) disable iff (!rst_n) &ctrl_frame_bank_closed);

  c_closed_beside_readout :
  cover property (@(posedge clk) disable iff (!rst_n)
      |ctrl_frame_bank_closed && |ctrl_frame_bank_readout);

  c_accumulating_beside_closed :
  cover property (@(posedge clk) disable iff (!rst_n)
      |ctrl_frame_bank_accum && |ctrl_frame_bank_closed);

  c_handover_after_done :
  cover property (@(posedge clk) disable iff (!rst_n) read_frame_done ##1 frame_read_desc_valid);

  c_take_at_close :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_regs_cfg_take && |ctrl_frame_bank_accum);

  c_implicit_end_close :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_read_desc_valid && close_implicit_q[frame_read_desc.bank]);

  c_short_histogram :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_read_desc_valid && frame_read_desc.short_hist);

  c_dropped_shots :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_read_desc_valid && frame_read_desc.dropped != '0);

endmodule

bind slr_spad_frame slr_spad_frame_chk u_slr_spad_frame_chk (.*);

/* verilator lint_on SYNCASYNCNET */
