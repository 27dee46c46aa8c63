// ============================================================================
// slr_surf_lane.sv : streaming surface search for one lane
// ============================================================================

module slr_surf_lane
  import slr_pkg::*;
  import slr_surf_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic        [    WINDOW_W-1:0]             surf_lane_window,
    input  logic        [TAIL_WEIGHT_W-1:0]            surf_lane_tail_weight,
    input  logic        [TAIL_DISTANCE_W-1:0]          surf_lane_tail_distance,
    input  logic                                       surf_lane_valid_s5,
    input  logic                                       surf_lane_first_s5,
    input  logic                                       surf_lane_last_s5,
    input  logic        [BEAT_SAMPLES-1:0][FILT_W-1:0] surf_lane_sample_s5,
    input  logic        [BEAT_SAMPLES-1:0]             surf_lane_clip_s5,
    input  logic        [BEAT_SAMPLES-1:0][ THR_W-1:0] surf_lane_threshold_s5,
    output logic                                       lane_fit_valid_s8,
    output surf_peak_t                                 lane_fit_peak_s8,
    output surf_start_t                                lane_bottom_start
);

  localparam int unsigned COMPARE_W = THR_W + 1;
  localparam int unsigned SPAN_W = WINDOW_W + 1;
  localparam int unsigned RUN_W = SLOT_W + 1;
  localparam int unsigned WIDTH_SUM_W = WIDTH_W + 1;
  localparam logic [WIDTH_W-1:0] WIDTH_MAX = '1;
  localparam logic [SPAN_W-1:0] BEAT_SPAN = SPAN_W'(BEAT_SAMPLES);
  localparam int unsigned TAIL_WAIT_W = $clog2(TAIL_WAIT_MAX + 1);
  localparam int unsigned TAIL_REACH_W = TAIL_DISTANCE_W + 1;
  localparam int unsigned TAIL_SLICE_W = 8;
  localparam int unsigned TAIL_SLICES = FILT_W / TAIL_SLICE_W;
  localparam int unsigned TAIL_SLICE_PROD_W = TAIL_SLICE_W + TAIL_WEIGHT_W + 1;

  if (FILT_W % TAIL_SLICE_W != 0) begin : g_bad_tail_slice
    $error("slr_surf_lane: the tail slices must cover the sample");
  end

  // Stage 6
  logic                                             valid_s6;
  logic                                             first_s6;
  logic                                             last_s6;
  logic        [BEAT_SAMPLES-1:0]                   above_s6;
  logic        [BEAT_SAMPLES-1:0][BEAT_SAMPLES-1:0] greater_s6;
  logic        [BEAT_SAMPLES-1:0][      FILT_W-1:0] sample_s6;
  logic        [BEAT_SAMPLES-1:0]                   clip_s6;

  // Tail slice products
  logic        [BEAT_SAMPLES-1:0][ TAIL_SLICES-1:0][TAIL_SLICE_PROD_W-1:0] tail_slice_s6;

  // Stage 7
  logic                                             valid_s7;
  logic                                             first_s7;
  logic                                             last_s7;
  logic        [ GATE_BEAT_W-1:0]                   beat_s7;
  logic                                             winner_valid_s7;
  logic        [      SLOT_W-1:0]                   winner_slot_s7;
  logic signed [      FILT_W-1:0]                   winner_sample_s7;
  logic        [BEAT_SAMPLES-1:0][      FILT_W-1:0] sample_s7;
  logic signed [BEAT_SAMPLES-1:0][      TAIL_W-1:0] tail_product_s7;

  // Return start, window, width and clip state
  logic                                             found_q;
  logic        [  GATE_BIN_W-1:0]                   start_bin_q;
  logic        [    WINDOW_W-1:0]                   remain_q;
  logic                                             run_open_q;
  logic        [     WIDTH_W-1:0]                   width_q;
  logic                                             clipped_q;
  logic        [ GATE_BEAT_W-1:0]                   beat_count_q;

  // Running maximum state
  logic                                             max_valid_q;
  logic signed [      FILT_W-1:0]                   max_sample_q;
  logic        [  GATE_BIN_W-1:0]                   max_bin_q;
  logic signed [      FILT_W-1:0]                   left_q;
  logic signed [      FILT_W-1:0]                   right_q;
  logic                                             right_pending_q;
  logic signed [      FILT_W-1:0]                   last_sample_q;

  // Tail bin state
  logic        [ TAIL_WAIT_W-1:0]                   tail_wait_q;
  logic        [      SLOT_W-1:0]                   tail_slot_q;
  logic signed [      TAIL_W-1:0]                   tail_scaled_q;

  // Stage 6 to 7 logic
  logic                                             searching;
  logic                                             start;
  logic        [      SLOT_W-1:0]                   first_above;
  logic        [ GATE_BEAT_W-1:0]                   beat_index;
  logic        [    WINDOW_W-1:0]                   remain;
  logic        [      SPAN_W-1:0]                   span;
  logic        [BEAT_SAMPLES-1:0]                   window_mask;
  logic        [    WINDOW_W-1:0]                   remain_next;
  logic                                             run_counting;
  logic                                             run_going;
  logic        [      SLOT_W-1:0]                   run_origin;
  logic        [       RUN_W-1:0]                   run_count;
  logic        [ WIDTH_SUM_W-1:0]                   width_sum;
  logic        [BEAT_SAMPLES-1:0]                   winner;
  logic        [      SLOT_W-1:0]                   winner_slot;
  logic signed [BEAT_SAMPLES-1:0][      TAIL_W-1:0] tail_product;

  // Stage 7 to 8 logic
  logic                                             take;
  logic                                             max_valid;
  logic                                             right_pending;
  logic        [ TAIL_WAIT_W-1:0]                   tail_wait;
  logic        [TAIL_REACH_W-1:0]                   tail_reach;
  logic        [ TAIL_WAIT_W-1:0]                   tail_beats;
  logic        [      SLOT_W-1:0]                   tail_slot;

  // Bottom start
  logic                                             decide;
  logic        [  GATE_BIN_W-1:0]                   decision_bin;
  logic                                             decide_s7;
  logic        [  GATE_BIN_W-1:0]                   decision_bin_s7;
  logic                                             start_valid_s8;
  logic        [  GATE_BIN_W-1:0]                   start_bin_s8;
  logic        [  GATE_BIN_W-1:0]                   start_decision_s8;

  // --------------------------------------------------------------------------
  // Stage 6: threshold and pairwise compares
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= surf_lane_valid_s5;
    end
  end

  // greater_s6[i][j] is only formed for i > j, where it holds y(i) > y(j)
  always_ff @(posedge clk) begin
    if (surf_lane_valid_s5) begin
      first_s6   <= surf_lane_first_s5;
      last_s6    <= surf_lane_last_s5;
      sample_s6  <= surf_lane_sample_s5;
      clip_s6    <= surf_lane_clip_s5;
      greater_s6 <= '0;
      for (int i = 0; i < BEAT_SAMPLES; i++) begin
        above_s6[i] <= signed'(COMPARE_W'(signed'(surf_lane_sample_s5[i])))
                       > signed'(COMPARE_W'(surf_lane_threshold_s5[i]));
        for (int j = 0; j < i; j++) begin
          greater_s6[i][j] <= signed'(surf_lane_sample_s5[i]) > signed'(surf_lane_sample_s5[j]);
        end
      end
    end
  end

  // Tail products of every bin, in 8-bit slices of the sample. The top slice
  // is signed and the lower ones are not. Each bin has its own copy of the
  // weight, because one copy drives too many multipliers. The copies follow
  // the setting between gates, which the gate spacing keeps apart.
  (* dont_touch = "true" *)
  logic [BEAT_SAMPLES-1:0][TAIL_WEIGHT_W-1:0] tail_weight_q;

  always_ff @(posedge clk) begin
    if (!surf_lane_valid_s5) begin
      for (int i = 0; i < BEAT_SAMPLES; i++) begin
        tail_weight_q[i] <= surf_lane_tail_weight;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (surf_lane_valid_s5) begin
      for (int i = 0; i < BEAT_SAMPLES; i++) begin
        for (int slice = 0; slice < TAIL_SLICES; slice++) begin
          if (slice == TAIL_SLICES - 1) begin
            tail_slice_s6[i][slice] <=
                signed'(surf_lane_sample_s5[i][slice*TAIL_SLICE_W+:TAIL_SLICE_W])
                * signed'({1'b0, tail_weight_q[i]});
          end else begin
            tail_slice_s6[i][slice] <=
                signed'({1'b0, surf_lane_sample_s5[i][slice*TAIL_SLICE_W+:TAIL_SLICE_W]})
                * signed'({1'b0, tail_weight_q[i]});
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 7: return start, window, width, beat maximum
  // --------------------------------------------------------------------------

  always_comb begin
    searching   = first_s6 || !found_q;
    start       = valid_s6 && searching && (above_s6 != '0);
    beat_index  = first_s6 ? '0 : beat_count_q;

    first_above = '0;
    for (int i = BEAT_SAMPLES - 1; i >= 0; i--) begin
      if (above_s6[i]) begin
        first_above = SLOT_W'(i);
      end
    end

    // Window bins still to come after this beat
    remain      = first_s6 ? '0 : remain_q;
    span        = SPAN_W'(first_above) + SPAN_W'(surf_lane_window);
    window_mask = '0;
    remain_next = remain;
    if (start) begin
      for (int i = 0; i < BEAT_SAMPLES; i++) begin
        window_mask[i] = (SLOT_W'(i) >= first_above) && (SPAN_W'(i) < span);
      end
      remain_next = (span > BEAT_SPAN) ? WINDOW_W'(span - BEAT_SPAN) : '0;
    end else if (valid_s6) begin
      for (int i = 0; i < BEAT_SAMPLES; i++) begin
        window_mask[i] = SPAN_W'(i) < SPAN_W'(remain);
      end
      remain_next = (SPAN_W'(remain) > BEAT_SPAN) ? WINDOW_W'(SPAN_W'(remain) - BEAT_SPAN) : '0;
    end

    // Run of bins above threshold from the return start
    run_counting = valid_s6 && (start || (!first_s6 && run_open_q));
    run_origin   = start ? first_above : '0;
    run_going    = run_counting;
    run_count    = '0;
    for (int i = 0; i < BEAT_SAMPLES; i++) begin
      if (SLOT_W'(i) >= run_origin) begin
        if (run_going && above_s6[i]) begin
          run_count = run_count + 1'b1;
        end else begin
          run_going = 1'b0;
        end
      end
    end
    width_sum = WIDTH_SUM_W'(first_s6 ? '0 : width_q) + WIDTH_SUM_W'(run_count);

    // First bin holding the beat maximum within the window
    for (int i = 0; i < BEAT_SAMPLES; i++) begin
      winner[i] = window_mask[i];
      for (int j = 0; j < BEAT_SAMPLES; j++) begin
        if (j < i && window_mask[j] && !greater_s6[i][j]) begin
          winner[i] = 1'b0;
        end
        if (j > i && window_mask[j] && greater_s6[j][i]) begin
          winner[i] = 1'b0;
        end
      end
    end
    winner_slot = '0;
    for (int i = 0; i < BEAT_SAMPLES; i++) begin
      if (winner[i]) begin
        winner_slot = SLOT_W'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7        <= 1'b0;
      winner_valid_s7 <= 1'b0;
      found_q         <= 1'b0;
      remain_q        <= '0;
      run_open_q      <= 1'b0;
      width_q         <= '0;
      clipped_q       <= 1'b0;
      beat_count_q    <= '0;
    end else begin
      valid_s7        <= valid_s6;
      winner_valid_s7 <= window_mask != '0;
      if (valid_s6) begin
        found_q      <= (!first_s6 && found_q) || start;
        remain_q     <= remain_next;
        run_open_q   <= run_going;
        width_q      <= (width_sum > WIDTH_SUM_W'(WIDTH_MAX)) ? WIDTH_MAX : WIDTH_W'(width_sum);
        clipped_q    <= (!first_s6 && clipped_q) || ((clip_s6 & window_mask) != '0);
        beat_count_q <= beat_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      start_bin_q <= {beat_index, first_above};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      first_s7         <= first_s6;
      last_s7          <= last_s6;
      beat_s7          <= beat_index;
      winner_slot_s7   <= winner_slot;
      winner_sample_s7 <= signed'(sample_s6[winner_slot]);
      sample_s7        <= sample_s6;
    end
  end

  // Tail products, a stage ahead of the tail bin select
  always_comb begin
    for (int i = 0; i < BEAT_SAMPLES; i++) begin
      tail_product[i] = '0;
      for (int slice = 0; slice < TAIL_SLICES; slice++) begin
        tail_product[i] = tail_product[i]
                        + (TAIL_W'(signed'(tail_slice_s6[i][slice])) << (slice * TAIL_SLICE_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      tail_product_s7 <= tail_product;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 8: running maximum and its neighbours
  // --------------------------------------------------------------------------

  always_comb begin
    max_valid = !first_s7 && max_valid_q;
    right_pending = !first_s7 && right_pending_q;
    take = valid_s7 && winner_valid_s7 && (!max_valid || (winner_sample_s7 > max_sample_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_fit_valid_s8 <= 1'b0;
      max_valid_q       <= 1'b0;
      right_pending_q   <= 1'b0;
    end else begin
      lane_fit_valid_s8 <= valid_s7 && last_s7;
      if (valid_s7) begin
        max_valid_q     <= max_valid || take;
        right_pending_q <= take ? (winner_slot_s7 == SLOT_W'(BEAT_SAMPLES - 1)) : 1'b0;
      end
    end
  end

  // y(m + 1) of a maximum in the last slot arrives with the next beat
  always_ff @(posedge clk) begin
    if (take) begin
      max_sample_q <= winner_sample_s7;
      max_bin_q <= {beat_s7, winner_slot_s7};
      left_q <= (winner_slot_s7 == '0) ? last_sample_q : signed'(sample_s7[winner_slot_s7-1'b1]);
      if (winner_slot_s7 != SLOT_W'(BEAT_SAMPLES - 1)) begin
        right_q <= signed'(sample_s7[winner_slot_s7+1'b1]);
      end
    end else if (valid_s7 && right_pending) begin
      right_q <= signed'(sample_s7[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      last_sample_q <= signed'(sample_s7[BEAT_SAMPLES-1]);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 8: tail bin m + d
  // --------------------------------------------------------------------------

  // The tail bin lies tail_beats beats after the peak's beat, in slot
  // tail_slot. Each new maximum restarts the wait and clears the tail, so a
  // tail bin past the gate's end leaves 0. A tail bin in the peak's own beat
  // is taken with the peak.
  always_comb begin
    tail_reach = TAIL_REACH_W'(winner_slot_s7) + TAIL_REACH_W'(surf_lane_tail_distance);
    tail_beats = TAIL_WAIT_W'(tail_reach >> SLOT_W);
    tail_slot  = tail_reach[SLOT_W-1:0];
    tail_wait  = first_s7 ? '0 : tail_wait_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_wait_q <= '0;
    end else if (valid_s7) begin
      if (take) begin
        tail_wait_q <= tail_beats;
      end else if (tail_wait != '0) begin
        tail_wait_q <= tail_wait - 1'b1;
      end else begin
        tail_wait_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      tail_slot_q   <= tail_slot;
      tail_scaled_q <= (tail_beats == '0) ? tail_product_s7[tail_slot] : '0;
    end else if (valid_s7 && tail_wait == TAIL_WAIT_W'(1)) begin
      tail_scaled_q <= tail_product_s7[tail_slot_q];
    end
  end

  // --------------------------------------------------------------------------
  // Bottom start, at the surface decision
  // --------------------------------------------------------------------------

  // The surface is decided with the beat that holds the window's last bin,
  // or with the last beat when the window runs past the gate. The pulse
  // carries the maximum after that beat.
  always_comb begin
    decide       = valid_s6 && (window_mask != '0) && (remain_next == '0 || last_s6);
    decision_bin = {beat_index, SLOT_W'(0)};
    for (int i = 0; i < BEAT_SAMPLES; i++) begin
      if (window_mask[i]) begin
        decision_bin = {beat_index, SLOT_W'(i)};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_s7      <= 1'b0;
      start_valid_s8 <= 1'b0;
    end else begin
      decide_s7      <= decide;
      start_valid_s8 <= decide_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      decision_bin_s7 <= decision_bin;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_s7) begin
      start_bin_s8      <= take ? {beat_s7, winner_slot_s7} : max_bin_q;
      start_decision_s8 <= decision_bin_s7;
    end
  end

  always_comb begin
    lane_bottom_start.valid        = start_valid_s8;
    lane_bottom_start.bin          = BIN_W'(start_bin_s8);
    lane_bottom_start.decision_bin = BIN_W'(start_decision_s8);
  end

  // --------------------------------------------------------------------------
  // Peak, held until the next gate
  // --------------------------------------------------------------------------

  always_comb begin
    lane_fit_peak_s8.found       = found_q;
    lane_fit_peak_s8.start       = start_bin_q;
    lane_fit_peak_s8.bin         = max_bin_q;
    lane_fit_peak_s8.left        = left_q;
    lane_fit_peak_s8.peak        = max_sample_q;
    lane_fit_peak_s8.right       = right_q;
    lane_fit_peak_s8.tail_scaled = tail_scaled_q;
    lane_fit_peak_s8.width       = width_q;
    lane_fit_peak_s8.clipped     = clipped_q;
  end

endmodule
