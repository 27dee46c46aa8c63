// ============================================================================
// slr_range_chk.sv : bound assertions for slr_range
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */

module slr_range_chk
  import slr_pkg::*;
  import slr_range_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            regs_range_flush,
    input logic                            s_nav_tvalid,
    input logic                            s_nav_tready,
    input logic                            capture_range_gate_end,
    // Only the sequence number is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input shot_info_t                      capture_range_shot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            accum_range_valid,
    // Only the final mark is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input acc_result_t                     accum_range_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            surf_range_valid,
    input logic                            bottom_range_valid,
    input logic                            range_regs_valid,
    // Only the stale flag is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input range_result_t                   range_regs_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input track_t                          range_capture_track,
    input logic          [    DELAY_W-1:0] track_step,
    input logic          [    DELAY_W-1:0] track_record_delay,
    input logic                            track_update,
    input logic                            track_found,
    input logic                            fifo_push,
    input logic                            fifo_pop,
    input logic                            fifo_full,
    input logic                            fifo_empty,
    input logic          [      TAG_W-1:0] fifo_head_tag,
    input logic          [NAV_COUNT_W-1:0] drain_count,
    input logic                            scan_busy,
    input logic                            scan_active,
    input logic          [NAV_COUNT_W-1:0] scan_left,
    input logic                            scan_take,
    input logic                            scan_done,
    input logic                            nav_done,
    input logic                            snell_sine_issue,
    input logic                            snell_remainder_valid,
    input logic                            snell_cos_valid,
    input logic                            depth_constants_used,
    input logic                            depth_trig_used,
    input logic                            depth_stale_used
);

  // verilog_format: off
  // Bottom result to range result: input register, products, sums, path
  // divider, then seven stages to the output register
  localparam int unsigned DEPTH_LATENCY    = 3 + PATH_QUOTIENT_W + 1 + 7;
  // Cycles from the end-of-gate pulse (E + 2) to the last allowed cycle
  localparam int unsigned RESULT_DEADLINE  = 120 - GATE_END_LATENCY;
  localparam int unsigned TRACK_DEADLINE   = TRACK_LATENCY - GATE_END_LATENCY;
  localparam int unsigned AGE_W            = 8;
  localparam logic [AGE_W-1:0] AGE_MAX     = '1;
  // verilog_format: on

  // Failure count, read by testbenches
  int unsigned             failures = 0;

  // --------------------------------------------------------------------------
  // Gate bookkeeping
  // --------------------------------------------------------------------------

  logic                    gate_open_q;
  logic        [AGE_W-1:0] gate_age_q;
  logic        [TAG_W-1:0] shot_tag_q;
  logic                    accum_seen_q;
  logic                    bottom_seen_q;
  logic                    track_pending_q;
  logic                    equal_taken_q;
  logic                    path_ready_q;
  logic                    trig_ready_q;
  logic                    nav_ready_q;
  logic        [TAG_W-1:0] shot_tag;
  logic        [TAG_W-1:0] head_distance;
  logic                    equal_taken;

  // The match starts in the end-of-gate cycle
  assign shot_tag = capture_range_gate_end ? capture_range_shot.seq[TAG_W-1:0] : shot_tag_q;
  assign head_distance = shot_tag - fifo_head_tag;
  assign equal_taken = scan_active && fifo_pop && head_distance == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_open_q     <= 1'b0;
      gate_age_q      <= '0;
      accum_seen_q    <= 1'b0;
      bottom_seen_q   <= 1'b0;
      track_pending_q <= 1'b0;
      equal_taken_q   <= 1'b0;
      path_ready_q    <= 1'b0;
      trig_ready_q    <= 1'b0;
      nav_ready_q     <= 1'b0;
      shot_tag_q      <= '0;
    end else if (capture_range_gate_end) begin
      gate_open_q     <= 1'b1;
      gate_age_q      <= AGE_W'(1);
      accum_seen_q    <= 1'b0;
      bottom_seen_q   <= 1'b0;
      track_pending_q <= 1'b0;
      equal_taken_q   <= equal_taken;
      path_ready_q    <= 1'b0;
      trig_ready_q    <= 1'b0;
      nav_ready_q     <= 1'b0;
      shot_tag_q      <= shot_tag;
    end else begin
      if (range_regs_valid) begin
        gate_open_q <= 1'b0;
      end
      if (gate_age_q != AGE_MAX) begin
        gate_age_q <= gate_age_q + 1'b1;
      end
      if (accum_range_valid) begin
        accum_seen_q    <= 1'b1;
        track_pending_q <= accum_range_result.final_shot;
      end
      if (range_capture_track.valid) begin
        track_pending_q <= 1'b0;
      end
      if (bottom_range_valid) begin
        bottom_seen_q <= 1'b1;
      end
      if (equal_taken) begin
        equal_taken_q <= 1'b1;
      end
      if (snell_remainder_valid) begin
        path_ready_q <= 1'b1;
      end
      if (snell_cos_valid) begin
        trig_ready_q <= 1'b1;
      end
      if (nav_done) begin
        nav_ready_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Nav stream and tag FIFO
  // --------------------------------------------------------------------------

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_nav_tready)
  else begin
    failures++;
    $error("slr_range: s_nav_tready high in reset");
  end

  a_ready_low_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_full |-> !s_nav_tready)
  else begin
    failures++;
    $error("slr_range: s_nav_tready high with the tag FIFO full");
  end

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
  else begin
    failures++;
    $error("slr_range: push into a full tag FIFO");
  end

  a_push_is_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> s_nav_tvalid && s_nav_tready)
  else begin
    failures++;
    $error("slr_range: push without a nav transfer");
  end

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty)
  else begin
    failures++;
    $error("slr_range: pop from an empty tag FIFO");
  end

  a_flush_drops :
  assert property (@(posedge clk) disable iff (!rst_n) regs_range_flush |-> !fifo_push)
  else begin
    failures++;
    $error("slr_range: nav beat kept during a flush");
  end

  a_flush_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_range_flush || drain_count != '0) && !fifo_empty |-> fifo_pop)
  else begin
    failures++;
    $error("slr_range: flush left a beat in the tag FIFO");
  end

  a_drain_held :
  assert property (@(posedge clk) disable iff (!rst_n) drain_count != '0 |-> !fifo_empty)
  else begin
    failures++;
    $error("slr_range: %0d beats to drain from an empty FIFO", drain_count);
  end

  // The flush signal means no shot is in flight, so no gate ends during it,
  // and the drain after it ends long before the next gate can
  a_no_match_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_range_gate_end |-> !regs_range_flush && drain_count == '0)
  else begin
    failures++;
    $error("slr_range: gate ended during a flush");
  end

  // --------------------------------------------------------------------------
  // Matching
  // --------------------------------------------------------------------------

  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) capture_range_gate_end |-> !scan_busy)
  else begin
    failures++;
    $error("slr_range: gate ended while the previous match ran");
  end

  a_scan_pops_earlier :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_active && fifo_pop && !scan_take |->
      head_distance != '0 && !head_distance[TAG_W-1])
  else begin
    failures++;
    $error("slr_range: dropped beat %0h not earlier than shot %0h", fifo_head_tag, shot_tag);
  end

  a_take_equal :
  assert property (@(posedge clk) disable iff (!rst_n) scan_take |-> head_distance == '0)
  else begin
    failures++;
    $error("slr_range: took beat %0h for shot %0h", fifo_head_tag, shot_tag);
  end

  // A match that ends stale with beats left stopped at a later tag
  a_stale_stop_later :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_done && !scan_take && scan_left != '0 |-> head_distance[TAG_W-1])
  else begin
    failures++;
    $error("slr_range: match stopped at beat %0h for shot %0h", fifo_head_tag, shot_tag);
  end

  a_stale_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      range_regs_valid |-> range_regs_result.nav_stale == !equal_taken_q)
  else begin
    failures++;
    $error("slr_range: nav_stale %0b with equal tag taken %0b", range_regs_result.nav_stale,
           equal_taken_q);
  end

  a_divider_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(capture_range_gate_end && snell_sine_issue))
  else begin
    failures++;
    $error("slr_range: index constant and sine issued together");
  end

  // --------------------------------------------------------------------------
  // Gate inputs
  // --------------------------------------------------------------------------

  a_accum_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      accum_range_valid |-> gate_open_q && !accum_seen_q && !capture_range_gate_end)
  else begin
    failures++;
    $error("slr_range: accumulator result outside its gate");
  end

  a_surf_after_accum :
  assert property (@(posedge clk) disable iff (!rst_n) surf_range_valid |-> accum_seen_q)
  else begin
    failures++;
    $error("slr_range: surface result before the accumulator result");
  end

  a_bottom_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      bottom_range_valid |-> gate_open_q && !bottom_seen_q && !capture_range_gate_end)
  else begin
    failures++;
    $error("slr_range: bottom result outside its gate");
  end

  a_constants_ready :
  assert property (@(posedge clk) disable iff (!rst_n) depth_constants_used |-> path_ready_q)
  else begin
    failures++;
    $error("slr_range: path constants used before they were ready");
  end

  a_trig_ready :
  assert property (@(posedge clk) disable iff (!rst_n) depth_trig_used |-> trig_ready_q)
  else begin
    failures++;
    $error("slr_range: sine and cosine used before they were ready");
  end

  a_nav_ready :
  assert property (@(posedge clk) disable iff (!rst_n) depth_stale_used |-> nav_ready_q)
  else begin
    failures++;
    $error("slr_range: result formed before the nav match");
  end

  // --------------------------------------------------------------------------
  // Range result
  // --------------------------------------------------------------------------

  // The history behind ##DEPTH_LATENCY is one bit deep
  /* verilator lint_off TICKCOUNT */
  a_depth_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      bottom_range_valid |-> ##DEPTH_LATENCY range_regs_valid)
  else begin
    failures++;
    $error("slr_range: no range result %0d cycles after the bottom", DEPTH_LATENCY);
  end
  /* verilator lint_on TICKCOUNT */

  a_result_one_per_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      range_regs_valid |-> gate_open_q && !capture_range_gate_end)
  else begin
    failures++;
    $error("slr_range: range result without an open gate");
  end

  a_gate_closed :
  assert property (@(posedge clk) disable iff (!rst_n) capture_range_gate_end |-> !gate_open_q)
  else begin
    failures++;
    $error("slr_range: gate ended before the previous range result");
  end

  a_result_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_open_q |-> int'(gate_age_q) <= RESULT_DEADLINE)
  else begin
    failures++;
    $error("slr_range: range result later than E + 120");
  end

  // --------------------------------------------------------------------------
  // Tracker
  // --------------------------------------------------------------------------

  a_track_only_final :
  assert property (@(posedge clk) disable iff (!rst_n) range_capture_track.valid |-> track_pending_q)
  else begin
    failures++;
    $error("slr_range: tracker pulse without a FINAL record");
  end

  a_track_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_pending_q |-> int'(gate_age_q) <= TRACK_DEADLINE)
  else begin
    failures++;
    $error("slr_range: tracker pulse later than E + %0d", TRACK_LATENCY);
  end

  a_track_within_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_update && track_found |=> range_capture_track.hold
      && (int'(range_capture_track.delay) - int'(track_record_delay) <= int'(track_step))
      && (int'(track_record_delay) - int'(range_capture_track.delay) <= int'(track_step)))
  else begin
    failures++;
    $error("slr_range: tracked delay %0d more than %0d from %0d", range_capture_track.delay,
           track_step, track_record_delay);
  end

  a_track_drop_on_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      range_capture_track.valid && !range_capture_track.hold |-> $past(
      !track_found
  ))
  else begin
    failures++;
    $error("slr_range: tracker value dropped on a surface");
  end

  // --------------------------------------------------------------------------
  // Cover
  // --------------------------------------------------------------------------

  c_stale :
  cover property (@(posedge clk) disable iff (!rst_n) range_regs_valid && range_regs_result.nav_stale);

  c_matched_after_drop :
  cover property (@(posedge clk) disable iff (!rst_n) scan_active && fifo_pop && !scan_take ##1 scan_take);

  c_stale_later_head :
  cover property (@(posedge clk) disable iff (!rst_n) scan_done && !scan_take && scan_left != '0);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_full && s_nav_tvalid);

  c_flush_drain :
  cover property (@(posedge clk) disable iff (!rst_n) !regs_range_flush && drain_count != '0);

  c_track_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      range_capture_track.valid && !range_capture_track.hold);

endmodule

bind slr_range slr_range_chk u_slr_range_chk (
    .*,
    .track_step           (gate_set_q.track_step),
    .track_record_delay   (u_track.record_delay_q),
    .track_update         (u_track.update_s2),
    .track_found          (u_track.found_s2),
    .fifo_push            (u_nav.fifo_push),
    .fifo_pop             (u_nav.fifo_pop),
    .fifo_full            (u_nav.fifo_full),
    .fifo_empty           (u_nav.fifo_empty),
    .fifo_head_tag        (u_nav.fifo_head.tag),
    .drain_count          (u_nav.drain_count_q),
    .scan_busy            (u_nav.scan_active_q),
    .scan_active          (u_nav.scan_active),
    .scan_left            (u_nav.scan_left),
    .scan_take            (u_nav.scan_take),
    .scan_done            (u_nav.scan_done),
    .nav_done             (u_nav.nav_snell_valid),
    .snell_sine_issue     (u_snell.sine_issue_q),
    .snell_remainder_valid(u_snell.remainder_valid_s1),
    .snell_cos_valid      (u_snell.sqrt_out_valid),
    .depth_constants_used (u_depth.valid_s1),
    .depth_trig_used      (u_depth.valid_s4),
    .depth_stale_used     (u_depth.valid_s8)
);

/* verilator lint_on SYNCASYNCNET */
