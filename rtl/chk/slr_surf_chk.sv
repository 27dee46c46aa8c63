// ============================================================================
// slr_surf_chk.sv : bound assertions for slr_surf
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */

module slr_surf_chk
  import slr_pkg::*;
  import slr_surf_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         mfilt_surf_valid,
    // Only the gate marks of the beat are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input filt_beat_t                   mfilt_surf_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         surf_regs_valid,
    input surf_result_t                 surf_regs_result,
    input logic         [ WINDOW_W-1:0] surf_lane_window,
    input logic         [NUM_LANES-1:0] lane_fit_valid_s8,
    input surf_peak_t   [NUM_LANES-1:0] lane_fit_peak_s8,
    input logic         [NUM_LANES-1:0] div_issue
);

  // Threshold, lane search, fit terms, lane issue, divider, result register
  localparam int LANE_STAGES = 3;
  localparam int FIT_STAGES = 2;
  localparam int DIV_LATENCY = DIV_QUOTIENT_W + 1;
  localparam int LATENCY = THR_STAGES + LANE_STAGES + FIT_STAGES + (NUM_LANES - 1)
                           + DIV_LATENCY + 1;

  logic                          in_gate_q;
  logic        [GATE_BEAT_W-1:0] beat_count_q;
  logic                          gap_ok_q;
  int unsigned                   idle_count_q;
  logic        [GATE_BEAT_W-1:0] beat_index;

  assign beat_index = mfilt_surf_beat.first ? '0 : beat_count_q;

  // --------------------------------------------------------------------------
  // Gate tracking
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_gate_q    <= 1'b0;
      beat_count_q <= '0;
      gap_ok_q     <= 1'b1;
      idle_count_q <= 0;
    end else if (mfilt_surf_valid) begin
      in_gate_q    <= !mfilt_surf_beat.last;
      beat_count_q <= beat_index + 1'b1;
      gap_ok_q     <= 1'b0;
      idle_count_q <= 0;
    end else if (!in_gate_q) begin
      if (idle_count_q + 1 >= LATENCY) begin
        gap_ok_q <= 1'b1;
      end
      if (idle_count_q < LATENCY) begin
        idle_count_q <= idle_count_q + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input beats
  // --------------------------------------------------------------------------

  a_first_outside_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      mfilt_surf_valid && mfilt_surf_beat.first |-> !in_gate_q)
  else $error("slr_surf: first beat inside a gate");

  a_beat_inside_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      mfilt_surf_valid && !mfilt_surf_beat.first |-> in_gate_q)
  else $error("slr_surf: beat outside a gate");

  a_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n) in_gate_q |-> mfilt_surf_valid)
  else $error("slr_surf: gap inside a gate");

  a_gate_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      mfilt_surf_valid |-> mfilt_surf_beat.last == (beat_index == GATE_BEAT_W'(GATE_BEATS - 1)))
  else $error("slr_surf: last beat at index %0d", beat_index);

  // The lane state is held from the end of a gate until its result is out
  a_gate_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      mfilt_surf_valid && mfilt_surf_beat.first |-> gap_ok_q)
  else $error("slr_surf: gate starts within %0d cycles of the last one", LATENCY);

  // --------------------------------------------------------------------------
  // One result per gate at the fixed latency
  // --------------------------------------------------------------------------

  // The history behind $past is one bit deep and LATENCY cycles long
  /* verilator lint_off TICKCOUNT */
  a_result_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      mfilt_surf_valid && mfilt_surf_beat.last |-> ##LATENCY surf_regs_valid)
  else $error("slr_surf: no result %0d cycles after the last beat", LATENCY);

  a_result_source :
  assert property (@(posedge clk) disable iff (!rst_n) surf_regs_valid |-> $past(
      mfilt_surf_valid && mfilt_surf_beat.last, LATENCY
  ))
  else $error("slr_surf: result without a gate");
  /* verilator lint_on TICKCOUNT */

  a_lanes_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_fit_valid_s8 == '0 || lane_fit_valid_s8 == '1)
  else $error("slr_surf: lanes finished in different cycles");

  a_divider_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(div_issue))
  else $error("slr_surf: two lanes issued to the divider at once");

  a_use_nir :
  assert property (@(posedge clk) disable iff (!rst_n)
      surf_regs_valid |-> surf_regs_result.use_nir == surf_regs_result.lane[LANE_NIR].found)
  else $error("slr_surf: use_nir differs from the NIR lane");

  // --------------------------------------------------------------------------
  // Per lane
  // --------------------------------------------------------------------------

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam int unsigned FRAC_MAX = (lane == LANE_GREEN) ? GREEN_FRAC_LIMIT : FRAC_LIMIT;

    int unsigned window_end;
    surf_lane_t  result;

    assign window_end = (int'(lane_fit_peak_s8[lane].start) + int'(surf_lane_window) - 1
                         > GATE_SAMPLES - 1) ? GATE_SAMPLES - 1
                       : int'(lane_fit_peak_s8[lane].start) + int'(surf_lane_window) - 1;
    assign result = surf_regs_result.lane[lane];

    a_peak_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_fit_valid_s8[lane] && lane_fit_peak_s8[lane].found |->
        lane_fit_peak_s8[lane].start <= lane_fit_peak_s8[lane].bin
        && int'(lane_fit_peak_s8[lane].bin) <= window_end)
    else
      $error(
          "slr_surf: lane %0d peak %0d outside window from %0d",
          lane,
          lane_fit_peak_s8[lane].bin,
          lane_fit_peak_s8[lane].start
      );

    a_peak_width :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_fit_valid_s8[lane] && lane_fit_peak_s8[lane].found |->
        lane_fit_peak_s8[lane].width != '0)
    else $error("slr_surf: lane %0d found with width 0", lane);

    a_unfound_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        surf_regs_valid && !result.found |-> result == '0)
    else $error("slr_surf: lane %0d has fields without a surface", lane);

    a_frac_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        surf_regs_valid && result.found |->
        result.frac >= -signed'((FRAC_W + 1)'(FRAC_MAX))
        && result.frac <= signed'((FRAC_W + 1)'(FRAC_MAX)))
    else $error("slr_surf: lane %0d fraction %0d out of range", lane, result.frac);

    a_edge_no_fit :
    assert property (@(posedge clk) disable iff (!rst_n)
        surf_regs_valid && result.found
        && (result.bin == '0 || result.bin == BIN_W'(GATE_SAMPLES - 1)) |->
        result.frac == '0 && result.edge_hit)
    else $error("slr_surf: lane %0d fitted at the gate edge", lane);

    a_amp_above_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        surf_regs_valid && result.found |-> signed'(result.amp) > 0)
    else $error("slr_surf: lane %0d amplitude not above zero", lane);

    c_fit_positive :
    cover property (@(posedge clk) disable iff (!rst_n)
        surf_regs_valid && result.found && result.frac > 0);

    c_fit_negative :
    cover property (@(posedge clk) disable iff (!rst_n)
        surf_regs_valid && result.found && result.frac < 0);

    c_clipped :
    cover property (@(posedge clk) disable iff (!rst_n)
        surf_regs_valid && result.found && result.clipped);

    c_edge :
    cover property (@(posedge clk) disable iff (!rst_n)
        surf_regs_valid && result.found && result.edge_hit);
  end

endmodule

bind slr_surf slr_surf_chk u_slr_surf_chk (
    .*,
    .div_issue(u_fit.fit_valid_q[NUM_LANES:1])
);

/* verilator lint_on SYNCASYNCNET */
