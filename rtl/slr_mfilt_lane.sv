// ============================================================================
// slr_mfilt_lane.sv : four-phase 24-tap filter of one lane
// ============================================================================

module slr_mfilt_lane
  import slr_pkg::*;
#(
    parameter int unsigned STAGES = 6
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            coef_load,
    input  logic [        STAGES:1]                         stage_load,
    input  logic                                            window_load,
    input  logic [BEAT_SAMPLES-1:0][  TAPS-1:0][LANE_W-1:0] window_next,
    input  logic [BEAT_SAMPLES-1:0][  TAPS-1:0]             window_zero,
    input  logic [        TAPS-1:0][COEF_W-1:0]             coef,
    input  logic [     SHIFT_W-1:0]                         filt_shift,
    output logic [BEAT_SAMPLES-1:0][FILT_W-1:0]             filtered
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------

  localparam int unsigned GROUP_TAPS = 3;
  localparam int unsigned GROUPS = TAPS / GROUP_TAPS;
  localparam int unsigned BLOCKS = (GROUPS + GROUP_TAPS - 1) / GROUP_TAPS;
  localparam int unsigned PRODUCT_W = LANE_W + COEF_W;
  localparam int unsigned TOTAL_W = PRODUCT_W + $clog2(TAPS);
  localparam int unsigned SHIFTED_W = TOTAL_W + 1;
  localparam int unsigned DIGITS = COEF_W / 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_DIGITS = DIGITS / HALVES;
  localparam int unsigned HALF_SHIFT = 2 * HALF_DIGITS;
  localparam int unsigned HALF_W = LANE_W + HALF_SHIFT + 1;
  localparam int unsigned GROUP_W = HALF_W + 2;
  localparam int unsigned BLOCK_W = GROUP_W + 2;
  localparam int unsigned HALF_TOTAL_W = BLOCK_W + 2;

  localparam logic signed [FILT_W-1:0] FILT_MAX = {1'b0, {(FILT_W - 1) {1'b1}}};
  localparam logic signed [FILT_W-1:0] FILT_MIN = {1'b1, {(FILT_W - 1) {1'b0}}};

  if (STAGES != 6 || GROUPS * GROUP_TAPS != TAPS || BLOCKS != GROUP_TAPS) begin : g_bad_shape
    $error("slr_mfilt_lane: the tree is built for 24 taps in 6 stages");
  end

  if (COEF_W % 2 != 0 || HALF_DIGITS * HALVES != DIGITS) begin : g_bad_digits
    $error("slr_mfilt_lane: %0d-bit coefficients do not split into two halves", COEF_W);
  end

  // --------------------------------------------------------------------------
  // Booth digits of the coefficients
  // --------------------------------------------------------------------------

  // Radix-4 digit -2 to 2, one-hot with none set for 0, so that a product
  // term is one AND-OR of the sample and its double
  typedef struct packed {
    logic minus_two;
    logic minus_one;
    logic plus_two;
    logic plus_one;
  } booth_digit_t;

  booth_digit_t [TAPS-1:0][DIGITS-1:0] coef_digits;

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      for (int digit = 0; digit < DIGITS; digit++) begin
        logic high;
        logic middle;
        logic low;
        high                              = coef[tap][2*digit+1];
        middle                            = coef[tap][2*digit];
        low                               = (digit == 0) ? 1'b0 : coef[tap][2*digit-1];
        coef_digits[tap][digit].minus_two = high && !middle && !low;
        coef_digits[tap][digit].minus_one = high && (middle != low);
        coef_digits[tap][digit].plus_two  = !high && middle && low;
        coef_digits[tap][digit].plus_one  = !high && (middle != low);
      end
    end
  end

  for (genvar phase = 0; phase < BEAT_SAMPLES; phase++) begin : g_phase

    // ------------------------------------------------------------------------
    // Coefficient copy
    // ------------------------------------------------------------------------

    // Every phase holds its own copy, so a digit drives one multiplier.
    // dont_touch stops synthesis from joining the equal copies back into one
    // high fan-out register. The copy is held as Booth digits, so the
    // recoding, which only changes between gates, is not timed with the
    // products.
    (* dont_touch = "true" *)
    booth_digit_t [TAPS-1:0][DIGITS-1:0] digit_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        digit_q <= '0;
      end else if (coef_load) begin
        digit_q <= coef_digits;
      end
    end

    // ------------------------------------------------------------------------
    // Stage 0: half products
    // ------------------------------------------------------------------------

    // The halves are formed as the window shifts, from the bins that move
    // into each tap's position, so they hold the products of the window of
    // stage 1 without adding a cycle. A bin that shifts in as zero gives zero
    // halves. Half 0 takes the low three digits and half 1 the high three.
    // A digit selects w, 2w, the inverse of either, or 0. The ones that
    // complete the negations sit at the digit positions and are added as one
    // more term.
    logic signed [HALF_W-1:0] half_term      [TAPS][HALVES] [HALF_DIGITS];
    logic        [HALF_W-1:0] negate_ones    [TAPS][HALVES];
    logic signed [HALF_W-1:0] half_product_s0[TAPS][HALVES];

    always_comb begin
      for (int tap = 0; tap < TAPS; tap++) begin
        for (int half = 0; half < HALVES; half++) begin
          negate_ones[tap][half] = '0;
          for (int digit = 0; digit < HALF_DIGITS; digit++) begin
            booth_digit_t              code;
            logic signed  [HALF_W-1:0] single;
            logic signed  [HALF_W-1:0] double;
            code = digit_q[tap][HALF_DIGITS*half+digit];
            single = HALF_W'($signed(window_next[phase][tap]));
            double = single <<< 1;
            half_term[tap][half][digit] = (({HALF_W{code.plus_one}} & single)
                | ({HALF_W{code.plus_two}} & double) | ({HALF_W{code.minus_one}} & ~single)
                | ({HALF_W{code.minus_two}} & ~double)) <<< (2 * digit);
            negate_ones[tap][half][2*digit] = code.minus_one || code.minus_two;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (window_load) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          for (int half = 0; half < HALVES; half++) begin
            if (window_zero[phase][tap]) begin
              half_product_s0[tap][half] <= '0;
            end else begin
              half_product_s0[tap][half] <= half_term[tap][half][0] + half_term[tap][half][1]
                  + half_term[tap][half][2] + $signed(negate_ones[tap][half]);
            end
          end
        end
      end
    end

    // ------------------------------------------------------------------------
    // Stages 1 to 4: adder tree
    // ------------------------------------------------------------------------

    // The low and high halves are summed in trees of their own, which keeps
    // each carry chain a few bits shorter than that of whole products. They
    // meet in the total with the high sum shifted by the low half's digits.
    logic signed [     GROUP_W-1:0] group_sum_s1 [GROUPS] [HALVES];
    logic signed [     BLOCK_W-1:0] block_sum_s2 [BLOCKS] [HALVES];
    logic signed [HALF_TOTAL_W-1:0] half_total_s3[HALVES];
    logic signed [     TOTAL_W-1:0] total_s4;

    always_ff @(posedge clk) begin
      if (stage_load[1]) begin
        for (int group = 0; group < GROUPS; group++) begin
          for (int half = 0; half < HALVES; half++) begin
            group_sum_s1[group][half] <= GROUP_W'(half_product_s0[GROUP_TAPS*group][half])
                + GROUP_W'(half_product_s0[GROUP_TAPS*group+1][half])
                + GROUP_W'(half_product_s0[GROUP_TAPS*group+2][half]);
          end
        end
      end
    end

    // Eight groups make blocks of three, three and two
    always_ff @(posedge clk) begin
      if (stage_load[2]) begin
        for (int half = 0; half < HALVES; half++) begin
          block_sum_s2[0][half] <= BLOCK_W'(group_sum_s1[0][half])
              + BLOCK_W'(group_sum_s1[1][half]) + BLOCK_W'(group_sum_s1[2][half]);
          block_sum_s2[1][half] <= BLOCK_W'(group_sum_s1[3][half])
              + BLOCK_W'(group_sum_s1[4][half]) + BLOCK_W'(group_sum_s1[5][half]);
          block_sum_s2[2][half] <= BLOCK_W'(group_sum_s1[6][half])
              + BLOCK_W'(group_sum_s1[7][half]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_load[3]) begin
        for (int half = 0; half < HALVES; half++) begin
          half_total_s3[half] <= HALF_TOTAL_W'(block_sum_s2[0][half])
              + HALF_TOTAL_W'(block_sum_s2[1][half]) + HALF_TOTAL_W'(block_sum_s2[2][half]);
        end
      end
    end

    // The total of 24 products fits TOTAL_W, so the sum is exact in it
    always_ff @(posedge clk) begin
      if (stage_load[4]) begin
        total_s4 <= (TOTAL_W'(half_total_s3[1]) <<< HALF_SHIFT) + TOTAL_W'(half_total_s3[0]);
      end
    end

    // ------------------------------------------------------------------------
    // Stages 5 and 6: rounding shift and saturation
    // ------------------------------------------------------------------------

    // rshr(v, s) is formed as ((2v >>> s) + 1) >>> 1, which also holds for
    // s = 0, so the shift and the rounding increment sit in separate stages.
    logic signed [SHIFTED_W-1:0] shifted_s5;
    logic signed [SHIFTED_W-1:0] incremented;
    logic signed [TOTAL_W-1:0]   rounded;
    logic signed [FILT_W-1:0]    filtered_s6;

    always_ff @(posedge clk) begin
      if (stage_load[5]) begin
        shifted_s5 <= $signed({total_s4, 1'b0}) >>> filt_shift;
      end
    end

    assign incremented = shifted_s5 + SHIFTED_W'(1);
    assign rounded     = TOTAL_W'(incremented >>> 1);

    always_ff @(posedge clk) begin
      if (stage_load[6]) begin
        if (rounded > TOTAL_W'(FILT_MAX)) begin
          filtered_s6 <= FILT_MAX;
        end else if (rounded < TOTAL_W'(FILT_MIN)) begin
          filtered_s6 <= FILT_MIN;
        end else begin
          filtered_s6 <= FILT_W'(rounded);
        end
      end
    end

    assign filtered[phase] = filtered_s6;
  end

endmodule
