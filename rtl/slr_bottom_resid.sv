// ============================================================================
// slr_bottom_resid.sv : decay subtraction and bottom threshold compare
// ============================================================================

module slr_bottom_resid
  import slr_pkg::*;
  import slr_bottom_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            line_resid_valid,
    input  logic                                            line_resid_first,
    input  logic                                            line_resid_last,
    input  logic        [ GATE_BEAT_W-1:0]                  line_resid_beat,
    input  logic        [BEAT_SAMPLES-1:0][     FILT_W-1:0] line_resid_sample,
    input  logic        [BEAT_SAMPLES-1:0][      AMP_W-1:0] line_resid_amp,
    input  logic        [BEAT_SAMPLES-1:0][    TABLE_W-1:0] line_resid_decay,
    input  logic                                            start_resid_found,
    input  logic        [  GATE_BIN_W-1:0]                  start_resid_bin,
    input  logic        [    REGION_W-1:0]                  start_resid_region,
    input  logic        [BEAT_SAMPLES-1:0][THRESHOLD_W-1:0] thr_resid_threshold_s3,
    output logic                                            resid_cand_valid_s4,
    output resid_beat_t                                     resid_cand_beat_s4
);

  // The amplitude is cut into slices of 4 bits, so no product is wider than
  // 4 x 16. The lowest slice product adds only its bits above the slice
  // width, because no other product reaches below that bit, and the rest of
  // the 15-bit fraction is dropped after the sum.
  localparam int unsigned AMP_SLICES = (AMP_W + PROD_SLICE_W - 1) / PROD_SLICE_W;
  localparam int unsigned SLICE_PROD_W = PROD_SLICE_W + TABLE_W;
  localparam int unsigned SCALED_SUM_W = AMP_W + TABLE_W - PROD_SLICE_W;
  localparam int unsigned SUM_SHIFT = DECAY_SHIFT - PROD_SLICE_W;
  localparam int unsigned COMPARE_W = (THRESHOLD_W + 1 > RESID_W) ? THRESHOLD_W + 1 : RESID_W;

  typedef struct packed {
    logic                    first;
    logic                    last;
    logic [GATE_BEAT_W-1:0]  beat;
    logic [BEAT_SAMPLES-1:0] search;
    logic [BEAT_SAMPLES-1:0] blank;
    logic [BEAT_SAMPLES-1:0] region;
  } tag_t;

  logic [             3:1]                                     valid_q;
  tag_t                                                        tag_in;
  logic [BEAT_SAMPLES-1:0]                                     past_start;
  logic [BEAT_SAMPLES-1:0]                                     past_blank;
  tag_t [             3:1]                                     tag_q;

  logic [BEAT_SAMPLES-1:0][      FILT_W-1:0]                   sample_s1;
  logic [BEAT_SAMPLES-1:0][      FILT_W-1:0]                   sample_s2;
  logic [BEAT_SAMPLES-1:0][  AMP_SLICES-1:0][PROD_SLICE_W-1:0] amp_slice;
  logic [BEAT_SAMPLES-1:0][  AMP_SLICES-1:0][SLICE_PROD_W-1:0] slice_prod_s1;
  // The low bits of the sum lie below the 15-bit fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEAT_SAMPLES-1:0][SCALED_SUM_W-1:0]                   scaled_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BEAT_SAMPLES-1:0][    SCALED_W-1:0]                   scaled_s2;
  logic [BEAT_SAMPLES-1:0][     RESID_W-1:0]                   resid_s3;

  // --------------------------------------------------------------------------
  // Search masks
  // --------------------------------------------------------------------------

  // Bins from the start bin on are searched, the blanking follows the start
  // bin, and candidates open only past it. A beat ahead of the start finds
  // found set with a region that may not have been formed yet, so both masks
  // also require a bin past the start.
  always_comb begin
    tag_in.first = line_resid_first;
    tag_in.last  = line_resid_last;
    tag_in.beat  = line_resid_beat;
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      past_start[slot] = start_resid_found && {line_resid_beat, SLOT_W'(slot)} > start_resid_bin;
      past_blank[slot] = REGION_W'({line_resid_beat, SLOT_W'(slot)}) >= start_resid_region;
      tag_in.search[slot] = start_resid_found
                            && {line_resid_beat, SLOT_W'(slot)} >= start_resid_bin;
      tag_in.blank[slot] = past_start[slot] && !past_blank[slot];
      tag_in.region[slot] = past_start[slot] && past_blank[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:1], line_resid_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (line_resid_valid) begin
      tag_q[1] <= tag_in;
    end
    for (int stage = 2; stage <= 3; stage++) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: amplitude times decay
  // --------------------------------------------------------------------------

  always_comb begin
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      amp_slice[slot] = (AMP_SLICES * PROD_SLICE_W)'(line_resid_amp[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (line_resid_valid) begin
      sample_s1 <= line_resid_sample;
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        for (int slice = 0; slice < AMP_SLICES; slice++) begin
          slice_prod_s1[slot][slice] <= SLICE_PROD_W'(amp_slice[slot][slice])
                                        * SLICE_PROD_W'(line_resid_decay[slot]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: floor(A x D / 32768)
  // --------------------------------------------------------------------------

  always_comb begin
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      scaled_sum[slot] = SCALED_SUM_W'(slice_prod_s1[slot][0][SLICE_PROD_W-1:PROD_SLICE_W]);
      for (int slice = 1; slice < AMP_SLICES; slice++) begin
        scaled_sum[slot] = scaled_sum[slot] + (SCALED_SUM_W'(slice_prod_s1[slot][slice])
                                              << ((slice - 1) * PROD_SLICE_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      sample_s2 <= sample_s1;
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        scaled_s2[slot] <= SCALED_W'(scaled_sum[slot] >> SUM_SHIFT);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: residual
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        resid_s3[slot] <= RESID_W'(signed'(sample_s2[slot])) - RESID_W'(scaled_s2[slot]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: threshold and pairwise compares
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resid_cand_valid_s4 <= 1'b0;
    end else begin
      resid_cand_valid_s4 <= valid_q[3];
    end
  end

  // greater[i][j] is only formed for i > j, where it holds r(i) > r(j)
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      resid_cand_beat_s4.first     <= tag_q[3].first;
      resid_cand_beat_s4.last      <= tag_q[3].last;
      resid_cand_beat_s4.beat      <= tag_q[3].beat;
      resid_cand_beat_s4.blank     <= tag_q[3].blank;
      resid_cand_beat_s4.region    <= tag_q[3].region;
      resid_cand_beat_s4.threshold <= thr_resid_threshold_s3;
      resid_cand_beat_s4.greater   <= '0;
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        resid_cand_beat_s4.resid[slot] <= resid_s3[slot];
        resid_cand_beat_s4.above[slot] <= tag_q[3].search[slot]
            && signed'(COMPARE_W'(signed'(resid_s3[slot])))
               > signed'(COMPARE_W'(thr_resid_threshold_s3[slot]));
        for (int other = 0; other < slot; other++) begin
          resid_cand_beat_s4.greater[slot][other] <= signed'(resid_s3[slot])
                                                     > signed'(resid_s3[other]);
        end
      end
    end
  end

endmodule
