// ============================================================================
// slr_bottom_thr.sv : bottom threshold from lane noise, gain, factor
// ============================================================================

module slr_bottom_thr
  import slr_pkg::*;
  import slr_bottom_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     line_thr_start,
    input  logic [LANE_NOISE_W-1:0]                  mfilt_thr_noise,
    input  logic [    FACTOR_W-1:0]                  regs_thr_factor,
    input  logic                                     line_thr_valid,
    input  logic [BEAT_SAMPLES-1:0][     GAIN_W-1:0] line_thr_gain,
    output logic [BEAT_SAMPLES-1:0][THRESHOLD_W-1:0] thr_resid_threshold_s4
);

  // Each product is split at bit 12 of its wide operand, where its fraction
  // is dropped, so no partial product is wider than 12 x 16. The next stage
  // adds the high product to the bits of the low one above the fraction.
  localparam int unsigned SPLIT_W = THRESHOLD_SHIFT;
  localparam int unsigned NOISE_HIGH_W = LANE_NOISE_W - SPLIT_W;
  localparam int unsigned SCALED_HIGH_W = NOISE_GAIN_W - SPLIT_W;
  localparam int unsigned NOISE_LOW_PROD_W = SPLIT_W + GAIN_W;
  localparam int unsigned NOISE_HIGH_PROD_W = NOISE_HIGH_W + GAIN_W;
  localparam int unsigned SCALED_LOW_PROD_W = SPLIT_W + FACTOR_W;
  localparam int unsigned SCALED_HIGH_PROD_W = SCALED_HIGH_W + FACTOR_W;

  logic [THRESHOLD_STAGES-2:0]                         valid_q;
  logic [    BEAT_SAMPLES-1:0][  NOISE_LOW_PROD_W-1:0] noise_low_prod_s1;
  logic [    BEAT_SAMPLES-1:0][ NOISE_HIGH_PROD_W-1:0] noise_high_prod_s1;
  logic [    BEAT_SAMPLES-1:0][      NOISE_GAIN_W-1:0] scaled_s2;
  logic [    BEAT_SAMPLES-1:0][ SCALED_LOW_PROD_W-1:0] scaled_low_prod_s3;
  logic [    BEAT_SAMPLES-1:0][SCALED_HIGH_PROD_W-1:0] scaled_high_prod_s3;

  // Noise and factor are fixed for a gate. Each product has its own copy of
  // the factor and each bin its own copy of the noise, so that no bit drives
  // more than one multiplier, and dont_touch keeps the copies apart.
  (* dont_touch = "true" *)
  logic [    BEAT_SAMPLES-1:0][      LANE_NOISE_W-1:0] noise_q;
  (* dont_touch = "true" *)
  logic [    BEAT_SAMPLES-1:0][          FACTOR_W-1:0] factor_low_q;
  (* dont_touch = "true" *)
  logic [    BEAT_SAMPLES-1:0][          FACTOR_W-1:0] factor_high_q;

  always_ff @(posedge clk) begin
    if (line_thr_start) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        noise_q[slot]       <= mfilt_thr_noise;
        factor_low_q[slot]  <= regs_thr_factor;
        factor_high_q[slot] <= regs_thr_factor;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[THRESHOLD_STAGES-3:0], line_thr_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Noise times gain
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (line_thr_valid) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        noise_low_prod_s1[slot]  <= NOISE_LOW_PROD_W'(noise_q[slot][SPLIT_W-1:0])
                                    * NOISE_LOW_PROD_W'(line_thr_gain[slot]);
        noise_high_prod_s1[slot] <= NOISE_HIGH_PROD_W'(noise_q[slot][LANE_NOISE_W-1:SPLIT_W])
                                    * NOISE_HIGH_PROD_W'(line_thr_gain[slot]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        scaled_s2[slot] <= NOISE_GAIN_W'(noise_high_prod_s1[slot])
                           + NOISE_GAIN_W'(noise_low_prod_s1[slot][NOISE_LOW_PROD_W-1:SPLIT_W]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scaled noise times factor
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        scaled_low_prod_s3[slot]  <= SCALED_LOW_PROD_W'(scaled_s2[slot][SPLIT_W-1:0])
                                     * SCALED_LOW_PROD_W'(factor_low_q[slot]);
        scaled_high_prod_s3[slot] <= SCALED_HIGH_PROD_W'(scaled_s2[slot][NOISE_GAIN_W-1:SPLIT_W])
                                     * SCALED_HIGH_PROD_W'(factor_high_q[slot]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        thr_resid_threshold_s4[slot] <= THRESHOLD_W'(scaled_high_prod_s3[slot])
            + THRESHOLD_W'(scaled_low_prod_s3[slot][SCALED_LOW_PROD_W-1:SPLIT_W]);
      end
    end
  end

endmodule
