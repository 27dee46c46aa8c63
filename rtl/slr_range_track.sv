// ============================================================================
// slr_range_track.sv : gate tracker
// ============================================================================

module slr_range_track
  import slr_pkg::*;
  import slr_range_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       capture_range_gate_end,
    input  logic                       accum_range_valid,
    // Only the final mark and the record's delay are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  acc_result_t                accum_range_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       surf_range_valid,
    // Only the reported lane's found bit and position are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  surf_result_t               surf_range_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  POS_W-1:0] range_track_target,
    input  logic         [DELAY_W-1:0] range_track_step,
    input  logic         [ HOLD_W-1:0] range_track_hold,
    output track_t                     range_capture_track
);

  localparam logic [HOLD_W-1:0] MISSES_MAX = '1;
  localparam logic signed [TRACK_SUM_W-1:0] DELAY_MAX = TRACK_SUM_W'((1 << DELAY_W) - 1);

  // --------------------------------------------------------------------------
  // Record
  // --------------------------------------------------------------------------

  // The accumulator result arrives between the end of the gate and the
  // surface result
  logic               record_final_q;
  logic [DELAY_W-1:0] record_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_final_q <= 1'b0;
    end else if (capture_range_gate_end || accum_range_valid) begin
      record_final_q <= !capture_range_gate_end && accum_range_result.final_shot;
    end
  end

  always_ff @(posedge clk) begin
    if (accum_range_valid) begin
      record_delay_q <= accum_range_result.delay;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: surface error, Q12.8
  // --------------------------------------------------------------------------

  logic                      surface_found;
  logic        [  POS_W-1:0] surface_pos;
  logic                      update_s1;
  logic                      found_s1;
  logic signed [ERROR_W-1:0] error_s1;

  assign surface_found = surf_range_result.lane[surf_range_result.use_nir].found;
  assign surface_pos   = surf_range_result.lane[surf_range_result.use_nir].pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s1 <= 1'b0;
    end else begin
      update_s1 <= surf_range_valid && record_final_q;
    end
  end

  always_ff @(posedge clk) begin
    if (surf_range_valid) begin
      found_s1 <= surface_found;
      error_s1 <= signed'({1'b0, surface_pos}) - signed'({1'b0, range_track_target});
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: whole samples, limited to the step
  // --------------------------------------------------------------------------

  logic                           update_s2;
  logic                           found_s2;
  logic signed [STEP_ERROR_W-1:0] step_error;
  logic signed [     LIMIT_W-1:0] step_limit;
  logic signed [     LIMIT_W-1:0] step_s2;

  // An arithmetic shift is the floor of the division by 256
  assign step_error = STEP_ERROR_W'(error_s1 >>> FRAC_W);
  assign step_limit = signed'({1'b0, range_track_step});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s2 <= 1'b0;
    end else begin
      update_s2 <= update_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (update_s1) begin
      found_s2 <= found_s1;
      if (LIMIT_W'(step_error) > step_limit) begin
        step_s2 <= step_limit;
      end else if (LIMIT_W'(step_error) < -step_limit) begin
        step_s2 <= -step_limit;
      end else begin
        step_s2 <= LIMIT_W'(step_error);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: tracker value and miss count
  // --------------------------------------------------------------------------

  logic signed [TRACK_SUM_W-1:0] delay_sum;
  logic        [    DELAY_W-1:0] delay_next;
  logic        [     HOLD_W-1:0] misses_q;
  logic        [     HOLD_W-1:0] misses_next;
  logic                          track_valid_q;
  logic                          track_held_q;
  logic        [    DELAY_W-1:0] track_delay_q;

  assign delay_sum   = signed'(TRACK_SUM_W'(record_delay_q)) + TRACK_SUM_W'(step_s2);
  assign misses_next = (misses_q == MISSES_MAX) ? MISSES_MAX : misses_q + 1'b1;

  always_comb begin
    if (delay_sum < 0) begin
      delay_next = '0;
    end else if (delay_sum > DELAY_MAX) begin
      delay_next = '1;
    end else begin
      delay_next = delay_sum[DELAY_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= 1'b0;
    end else begin
      track_valid_q <= update_s2;
    end
  end

  // A surface sets the value and clears the miss count. A miss drops the
  // value once the count reaches TRACK_HOLD, at the first miss when it is 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misses_q      <= '0;
      track_held_q  <= 1'b0;
      track_delay_q <= '0;
    end else if (update_s2) begin
      if (found_s2) begin
        misses_q      <= '0;
        track_held_q  <= 1'b1;
        track_delay_q <= delay_next;
      end else begin
        misses_q <= misses_next;
        if (misses_next >= range_track_hold) begin
          track_held_q <= 1'b0;
        end
      end
    end
  end

  assign range_capture_track.valid = track_valid_q;
  assign range_capture_track.hold  = track_held_q;
  assign range_capture_track.delay = track_delay_q;

endmodule
