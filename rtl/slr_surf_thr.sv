// ============================================================================
// slr_surf_thr.sv : surface threshold from lane noise, gain, factor
// ============================================================================

module slr_surf_thr
  import slr_pkg::*;
  import slr_surf_pkg::*;
#(
    parameter int unsigned BINS = BEAT_SAMPLES
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                surf_thr_valid,
    input  logic [LANE_NOISE_W-1:0]             surf_thr_noise,
    input  logic [        BINS-1:0][GAIN_W-1:0] surf_thr_gain,
    input  logic [    FACTOR_W-1:0]             surf_thr_factor,
    output logic [        BINS-1:0][ THR_W-1:0] thr_surf_threshold_s5
);

  // Each product is split at bit 12 of its wide operand, where its fraction
  // is dropped, so no partial product is wider than 12 x 16. The next stage
  // adds the high product to the bits of the low one above the fraction.
  localparam int unsigned SPLIT_W = THR_SHIFT;
  localparam int unsigned NOISE_HIGH_W = LANE_NOISE_W - SPLIT_W;
  localparam int unsigned SCALED_HIGH_W = NOISE_GAIN_W - SPLIT_W;
  localparam int unsigned NOISE_LOW_PROD_W = SPLIT_W + GAIN_W;
  localparam int unsigned NOISE_HIGH_PROD_W = NOISE_HIGH_W + GAIN_W;
  localparam int unsigned SCALED_LOW_PROD_W = SPLIT_W + FACTOR_W;
  localparam int unsigned SCALED_HIGH_PROD_W = SCALED_HIGH_W + FACTOR_W;

  if (THR_STAGES != 5) begin : g_bad_stages
    $error("slr_surf_thr: the threshold is built in 5 stages, not %0d", THR_STAGES);
  end

  logic [THR_STAGES-2:0]                         valid_q;

  logic [      BINS-1:0][            GAIN_W-1:0] gain_s1;
  logic [      BINS-1:0][  NOISE_LOW_PROD_W-1:0] noise_low_prod_s2;
  logic [      BINS-1:0][ NOISE_HIGH_PROD_W-1:0] noise_high_prod_s2;
  logic [      BINS-1:0][      NOISE_GAIN_W-1:0] scaled_s3;
  logic [      BINS-1:0][ SCALED_LOW_PROD_W-1:0] scaled_low_prod_s4;
  logic [      BINS-1:0][SCALED_HIGH_PROD_W-1:0] scaled_high_prod_s4;

  // Each bin carries its own copy of the noise and the factor, so a bit of
  // either drives the multipliers of one bin. dont_touch stops synthesis
  // from joining the equal copies back into one high fan-out register.
  (* dont_touch = "true" *)
  logic [      BINS-1:0][      LANE_NOISE_W-1:0] noise_s1;
  (* dont_touch = "true" *)
  logic [      BINS-1:0][          FACTOR_W-1:0] factor_s1;
  (* dont_touch = "true" *)
  logic [      BINS-1:0][          FACTOR_W-1:0] factor_s2;
  (* dont_touch = "true" *)
  logic [      BINS-1:0][          FACTOR_W-1:0] factor_s3;

  // --------------------------------------------------------------------------
  // Stage valids
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[THR_STAGES-3:0], surf_thr_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------

  // The noise and factor of a gate's first beat are chosen in the cycle they
  // arrive, so the multipliers start from this stage's flops.
  always_ff @(posedge clk) begin
    if (surf_thr_valid) begin
      for (int b = 0; b < BINS; b++) begin
        noise_s1[b]  <= surf_thr_noise;
        gain_s1[b]   <= surf_thr_gain[b];
        factor_s1[b] <= surf_thr_factor;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Noise times gain
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      factor_s2 <= factor_s1;
      for (int b = 0; b < BINS; b++) begin
        noise_low_prod_s2[b]  <= NOISE_LOW_PROD_W'(noise_s1[b][SPLIT_W-1:0])
                                 * NOISE_LOW_PROD_W'(gain_s1[b]);
        noise_high_prod_s2[b] <= NOISE_HIGH_PROD_W'(noise_s1[b][LANE_NOISE_W-1:SPLIT_W])
                                 * NOISE_HIGH_PROD_W'(gain_s1[b]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      factor_s3 <= factor_s2;
      for (int b = 0; b < BINS; b++) begin
        scaled_s3[b] <= (NOISE_GAIN_W'(noise_high_prod_s2[b]) << (SPLIT_W - THR_SHIFT))
                        + NOISE_GAIN_W'(noise_low_prod_s2[b][NOISE_LOW_PROD_W-1:THR_SHIFT]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scaled noise times factor
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int b = 0; b < BINS; b++) begin
        scaled_low_prod_s4[b]  <= SCALED_LOW_PROD_W'(scaled_s3[b][SPLIT_W-1:0])
                                  * SCALED_LOW_PROD_W'(factor_s3[b]);
        scaled_high_prod_s4[b] <= SCALED_HIGH_PROD_W'(scaled_s3[b][NOISE_GAIN_W-1:SPLIT_W])
                                  * SCALED_HIGH_PROD_W'(factor_s3[b]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int b = 0; b < BINS; b++) begin
        thr_surf_threshold_s5[b] <= (THR_W'(scaled_high_prod_s4[b]) << (SPLIT_W - THR_SHIFT))
                                    + THR_W'(scaled_low_prod_s4[b][SCALED_LOW_PROD_W-1:THR_SHIFT]);
      end
    end
  end

endmodule
