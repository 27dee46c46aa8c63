// ============================================================================
// slr_bottom_cand.sv : bottom candidates, merged width and fit terms
// ============================================================================

module slr_bottom_cand
  import slr_pkg::*;
  import slr_bottom_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic        [ WIDTH_W-1:0] regs_cand_width_min,
    input  logic        [ WIDTH_W-1:0] regs_cand_width_max,
    input  logic        [  CONF_W-1:0] regs_cand_conf_min,
    input  logic                       resid_cand_valid,
    input  resid_beat_t                resid_cand_beat,
    output logic        [MERGED_W-1:0] cand_select_merged,
    output logic                       cand_list_valid_s3,
    output logic        [  FILT_W-1:0] cand_list_amp_s3,
    output logic                       cand_list_valid_s4,
    output entry_t                     cand_list_entry_s4,
    output logic                       cand_list_done_s4
);

  localparam int unsigned GAP_W = 2;
  localparam logic [GAP_W-1:0] GAP_CLOSE = GAP_W'(3);
  localparam int unsigned CLOSE_COUNT_W = 2;
  localparam int unsigned WIDTH_SUM_W = WIDTH_W + 1;
  localparam logic [WIDTH_W-1:0] WIDTH_MAX = '1;
  localparam logic [GATE_BIN_W-1:0] LAST_BIN = GATE_BIN_W'(GATE_SAMPLES - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(BEAT_SAMPLES - 1);

  // Track state
  logic                             open_q;
  logic        [         GAP_W-1:0] gap_q;
  logic        [      MERGED_W-1:0] merged_q;
  logic signed [       RESID_W-1:0] last_resid_q;

  // Stage 1 logic
  logic                             open;
  logic        [         GAP_W-1:0] gap;
  logic                             open_at_start;
  logic        [ CLOSE_COUNT_W-1:0] close_count;
  logic        [  BEAT_SAMPLES-1:0] segment_mask;
  logic        [  BEAT_SAMPLES-1:0] winner;
  logic        [        SLOT_W-1:0] winner_slot;
  logic        [  COUNT_BEAT_W-1:0] segment_count;
  logic        [  COUNT_BEAT_W-1:0] merged_count;
  track_beat_t                      track_next;

  // Stage 1
  logic                             track_valid_s1;
  track_beat_t                      track_s1;

  // Candidate state and close
  logic                             cand_valid_q;
  peak_t                            cand_peak_q;
  logic        [       WIDTH_W-1:0] cand_width_q;
  logic                             flush_q;
  peak_t                            closing_peak;
  logic                             cand_valid;
  peak_t                            cand_peak;
  logic        [       WIDTH_W-1:0] cand_width;
  logic        [   WIDTH_SUM_W-1:0] width_sum;
  logic                             emit;

  // Stage 2
  logic                             close_valid_s2;
  candidate_t                       close_s2;
  logic                             done_s2;

  // Stage 3
  logic                             terms_valid_s3;
  logic                             done_s3;
  logic        [        FILT_W-1:0] amp_s3;
  logic        [    GATE_BIN_W-1:0] bin_s3;
  logic        [       WIDTH_W-1:0] width_s3;
  logic        [   THRESHOLD_W-1:0] threshold_s3;
  logic                             width_ok_s3;
  logic        [CONF_PRODUCT_W-1:0] conf_product_s3;
  logic signed [         NUM_W-1:0] num_s3;
  logic signed [    DEN_HALF_W-1:0] twice_peak_left_s3;
  logic signed [       RESID_W-1:0] right_s3;

  // Stage 4 logic
  logic signed [    DEN_HALF_W-1:0] den_half;

  // --------------------------------------------------------------------------
  // Stage 1: candidate track and merged width
  // --------------------------------------------------------------------------

  // A candidate closes at the fourth non-above bin in a row. Its above bins
  // in a beat all come before such a close or after it, never on both sides,
  // so each beat has one segment of candidate bins.
  always_comb begin
    open          = !resid_cand_beat.first && open_q;
    gap           = resid_cand_beat.first ? '0 : gap_q;
    open_at_start = open;
    close_count   = '0;
    segment_mask  = '0;
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      if (resid_cand_beat.region[slot]) begin
        if (resid_cand_beat.above[slot]) begin
          open               = 1'b1;
          gap                = '0;
          segment_mask[slot] = 1'b1;
        end else if (open) begin
          if (gap == GAP_CLOSE) begin
            close_count = close_count + 1'b1;
            open        = 1'b0;
            gap         = '0;
          end else begin
            gap = gap + 1'b1;
          end
        end
      end
    end

    // First bin holding the segment maximum
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      winner[slot] = segment_mask[slot];
      for (int other = 0; other < BEAT_SAMPLES; other++) begin
        if (other < slot && segment_mask[other] && !resid_cand_beat.greater[slot][other]) begin
          winner[slot] = 1'b0;
        end
        if (other > slot && segment_mask[other] && resid_cand_beat.greater[other][slot]) begin
          winner[slot] = 1'b0;
        end
      end
    end
    winner_slot   = '0;
    segment_count = '0;
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      if (winner[slot]) begin
        winner_slot = SLOT_W'(slot);
      end
      segment_count = segment_count + COUNT_BEAT_W'(segment_mask[slot]);
    end

    // Merged width, above bins inside the blanking. It counts at most
    // BOT_BLANK bins, so it cannot wrap.
    merged_count = '0;
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      merged_count = merged_count
                     + COUNT_BEAT_W'(resid_cand_beat.blank[slot] && resid_cand_beat.above[slot]);
    end

    track_next.last = resid_cand_beat.last;
    track_next.close_open = close_count != '0;
    track_next.segment = segment_mask != '0;
    track_next.segment_new = !open_at_start || close_count != '0;
    track_next.segment_count = segment_count;
    track_next.peak.resid = signed'(resid_cand_beat.resid[winner_slot]);
    track_next.peak.bin = {resid_cand_beat.beat, winner_slot};
    track_next.peak.threshold = resid_cand_beat.threshold[winner_slot];
    track_next.peak.left               = (winner_slot == '0) ? last_resid_q
                                         : signed'(resid_cand_beat.resid[winner_slot-1'b1]);
    track_next.peak.right              = (winner_slot == LAST_SLOT) ? '0
                                         : signed'(resid_cand_beat.resid[winner_slot+1'b1]);
    track_next.peak.right_pending = winner_slot == LAST_SLOT;
    track_next.resid_first = signed'(resid_cand_beat.resid[0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      gap_q          <= '0;
      merged_q       <= '0;
      track_valid_s1 <= 1'b0;
    end else begin
      track_valid_s1 <= resid_cand_valid;
      if (resid_cand_valid) begin
        open_q   <= open;
        gap_q    <= gap;
        merged_q <= (resid_cand_beat.first ? '0 : merged_q) + MERGED_W'(merged_count);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resid_cand_valid) begin
      track_s1     <= track_next;
      last_resid_q <= signed'(resid_cand_beat.resid[BEAT_SAMPLES-1]);
    end
  end

  assign cand_select_merged = merged_q;

  // --------------------------------------------------------------------------
  // Stage 2: candidate maximum and close
  // --------------------------------------------------------------------------

  // r(m + 1) of a maximum in the last slot arrives with the next beat. A
  // candidate that closes in a beat has no bins in it, so its peak is final
  // once that right neighbour is in. The candidate still open after the last
  // beat closes in the cycle after it.
  always_comb begin
    closing_peak = cand_peak_q;
    if (track_valid_s1 && cand_peak_q.right_pending) begin
      closing_peak.right         = track_s1.resid_first;
      closing_peak.right_pending = 1'b0;
    end

    emit       = (track_valid_s1 && track_s1.close_open) || (flush_q && cand_valid_q);
    cand_valid = cand_valid_q && !emit;
    cand_peak  = closing_peak;
    cand_width = cand_width_q;
    width_sum  = WIDTH_SUM_W'(cand_width_q) + WIDTH_SUM_W'(track_s1.segment_count);
    if (track_valid_s1 && track_s1.segment) begin
      if (track_s1.segment_new) begin
        cand_valid = 1'b1;
        cand_peak  = track_s1.peak;
        cand_width = WIDTH_W'(track_s1.segment_count);
      end else begin
        if (track_s1.peak.resid > closing_peak.resid) begin
          cand_peak = track_s1.peak;
        end
        cand_width = (width_sum > WIDTH_SUM_W'(WIDTH_MAX)) ? WIDTH_MAX : WIDTH_W'(width_sum);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q   <= 1'b0;
      flush_q        <= 1'b0;
      close_valid_s2 <= 1'b0;
      done_s2        <= 1'b0;
    end else begin
      cand_valid_q   <= cand_valid;
      flush_q        <= track_valid_s1 && track_s1.last;
      close_valid_s2 <= emit;
      done_s2        <= flush_q;
    end
  end

  always_ff @(posedge clk) begin
    if (track_valid_s1) begin
      cand_peak_q  <= cand_peak;
      cand_width_q <= cand_width;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      close_s2.amp <= FILT_W'(closing_peak.resid);
      close_s2.bin <= closing_peak.bin;
      close_s2.width <= cand_width_q;
      close_s2.threshold <= closing_peak.threshold;
      close_s2.left <= closing_peak.left;
      close_s2.right <= closing_peak.right;
      close_s2.conf_low  <= CONF_PART_W'(regs_cand_conf_min)
                            * CONF_PART_W'(closing_peak.threshold[CONF_SPLIT_W-1:0]);
      close_s2.conf_high <= CONF_PART_W'(regs_cand_conf_min)
                            * CONF_PART_W'(closing_peak.threshold[THRESHOLD_W-1:CONF_SPLIT_W]);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: confidence bound and fit terms
  // --------------------------------------------------------------------------

  // min(31, floor(4 r / thr)) >= BOT_CONF_MIN exactly when 4 r >= BOT_CONF_MIN
  // x thr, so the limit is tested per candidate without a divider. The
  // product is formed in two halves at the close and summed here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      terms_valid_s3 <= 1'b0;
      done_s3        <= 1'b0;
    end else begin
      terms_valid_s3 <= close_valid_s2;
      done_s3        <= done_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid_s2) begin
      amp_s3 <= close_s2.amp;
      bin_s3 <= close_s2.bin;
      width_s3 <= close_s2.width;
      threshold_s3 <= close_s2.threshold;
      width_ok_s3 <= close_s2.width >= regs_cand_width_min && close_s2.width <= regs_cand_width_max;
      conf_product_s3 <= (CONF_PRODUCT_W'(close_s2.conf_high) << CONF_SPLIT_W)
                         + CONF_PRODUCT_W'(close_s2.conf_low);
      num_s3 <= NUM_W'(close_s2.right) - NUM_W'(close_s2.left);
      twice_peak_left_s3 <= (DEN_HALF_W'(close_s2.amp) <<< 1) - DEN_HALF_W'(close_s2.left);
      right_s3 <= close_s2.right;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: list entry
  // --------------------------------------------------------------------------

  assign den_half = twice_peak_left_s3 - DEN_HALF_W'(right_s3);

  // The list ranks the amplitude a cycle ahead of the entry
  assign cand_list_valid_s3 = terms_valid_s3;
  assign cand_list_amp_s3 = amp_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_list_valid_s4 <= 1'b0;
      cand_list_done_s4  <= 1'b0;
    end else begin
      cand_list_valid_s4 <= terms_valid_s3;
      cand_list_done_s4  <= done_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (terms_valid_s3) begin
      cand_list_entry_s4.amp <= amp_s3;
      cand_list_entry_s4.bin <= bin_s3;
      cand_list_entry_s4.width <= width_s3;
      cand_list_entry_s4.threshold <= threshold_s3;
      cand_list_entry_s4.pass         <= width_ok_s3
          && CONF_PRODUCT_W'({amp_s3, CONF_SCALE'(0)}) >= conf_product_s3;
      cand_list_entry_s4.fit <= bin_s3 != '0 && bin_s3 != LAST_BIN && den_half > 0;
      cand_list_entry_s4.num_negative <= num_s3 < 0;
      cand_list_entry_s4.num_mag <= NUM_MAG_W'((num_s3 < 0) ? -num_s3 : num_s3);
      cand_list_entry_s4.den_half <= den_half[DEN_HALF_W-2:0];
    end
  end

endmodule
