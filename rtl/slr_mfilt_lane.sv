// ============================================================================
// slr_mfilt_lane.sv
// Four-phase 24-tap filter of one lane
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
    input  logic [BEAT_SAMPLES-1:0][  TAPS-1:0][LANE_W-1:0] window,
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
  localparam int unsigned GROUP_W = PRODUCT_W + 2;
  localparam int unsigned BLOCK_W = GROUP_W + 2;
  localparam int unsigned TOTAL_W = PRODUCT_W + $clog2(TAPS);
  localparam int unsigned SHIFTED_W = TOTAL_W + 1;

  localparam logic signed [FILT_W-1:0] FILT_MAX = {1'b0, {(FILT_W - 1) {1'b1}}};
  localparam logic signed [FILT_W-1:0] FILT_MIN = {1'b1, {(FILT_W - 1) {1'b0}}};

  if (STAGES != 6 || GROUPS * GROUP_TAPS != TAPS || BLOCKS != GROUP_TAPS) begin : g_bad_shape
    $error("slr_mfilt_lane: the tree is built for 24 taps in 6 stages");
  end

  for (genvar phase = 0; phase < BEAT_SAMPLES; phase++) begin : g_phase

    // ------------------------------------------------------------------------
    // Coefficient copy
    // ------------------------------------------------------------------------

    // Every phase holds its own copy, so a coefficient bit drives one
    // multiplier. dont_touch stops synthesis from joining the equal copies
    // back into one high fan-out register.
    (* dont_touch = "true" *)
    logic [TAPS-1:0][COEF_W-1:0] coef_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        coef_q <= '0;
      end else if (coef_load) begin
        coef_q <= coef;
      end
    end

    // ------------------------------------------------------------------------
    // Stage 1: tap products
    // ------------------------------------------------------------------------

    logic signed [PRODUCT_W-1:0] product_s1[TAPS];

    always_ff @(posedge clk) begin
      if (stage_load[1]) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          product_s1[tap] <= $signed(window[phase][tap]) * $signed(coef_q[tap]);
        end
      end
    end

    // ------------------------------------------------------------------------
    // Stages 2 to 4: adder tree of three-input adds
    // ------------------------------------------------------------------------

    logic signed [GROUP_W-1:0] group_sum_s2[GROUPS];
    logic signed [BLOCK_W-1:0] block_sum_s3[BLOCKS];
    logic signed [TOTAL_W-1:0] total_s4;

    always_ff @(posedge clk) begin
      if (stage_load[2]) begin
        for (int group = 0; group < GROUPS; group++) begin
          group_sum_s2[group] <= GROUP_W'(product_s1[GROUP_TAPS*group])
              + GROUP_W'(product_s1[GROUP_TAPS*group+1])
              + GROUP_W'(product_s1[GROUP_TAPS*group+2]);
        end
      end
    end

    // Eight groups make blocks of three, three and two
    always_ff @(posedge clk) begin
      if (stage_load[3]) begin
        block_sum_s3[0] <= BLOCK_W'(group_sum_s2[0]) + BLOCK_W'(group_sum_s2[1])
            + BLOCK_W'(group_sum_s2[2]);
        block_sum_s3[1] <= BLOCK_W'(group_sum_s2[3]) + BLOCK_W'(group_sum_s2[4])
            + BLOCK_W'(group_sum_s2[5]);
        block_sum_s3[2] <= BLOCK_W'(group_sum_s2[6]) + BLOCK_W'(group_sum_s2[7]);
      end
    end

    always_ff @(posedge clk) begin
      if (stage_load[4]) begin
        total_s4 <= TOTAL_W'(block_sum_s3[0]) + TOTAL_W'(block_sum_s3[1])
            + TOTAL_W'(block_sum_s3[2]);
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
