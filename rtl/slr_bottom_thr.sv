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

  // The noise and the scaled noise are cut into slices of 4 bits, so no
  // product is wider than 4 x 16. Slices of 6 and 8 bits left these products
  // with less than a tenth of the period to spare after synthesis. The lowest
  // slice product adds only its bits above the slice width, because no other
  // product reaches below that bit, and the rest of the 12-bit fraction is
  // dropped after the sum.
  localparam int unsigned NOISE_SLICES = (LANE_NOISE_W + PROD_SLICE_W - 1) / PROD_SLICE_W;
  localparam int unsigned SCALED_SLICES = (NOISE_GAIN_W + PROD_SLICE_W - 1) / PROD_SLICE_W;
  localparam int unsigned NOISE_PROD_W = PROD_SLICE_W + GAIN_W;
  localparam int unsigned SCALED_PROD_W = PROD_SLICE_W + FACTOR_W;
  localparam int unsigned NOISE_GAIN_SUM_W = LANE_NOISE_W + GAIN_W - PROD_SLICE_W;
  localparam int unsigned THRESHOLD_SUM_W = NOISE_GAIN_W + FACTOR_W - PROD_SLICE_W;
  localparam int unsigned SUM_SHIFT = THRESHOLD_SHIFT - PROD_SLICE_W;

  logic [THRESHOLD_STAGES-2:0]                                          valid_q;
  logic [    BEAT_SAMPLES-1:0][    NOISE_SLICES-1:0][ PROD_SLICE_W-1:0] noise_slice;
  logic [    BEAT_SAMPLES-1:0][   SCALED_SLICES-1:0][ PROD_SLICE_W-1:0] scaled_slice;
  logic [    BEAT_SAMPLES-1:0][    NOISE_SLICES-1:0][ NOISE_PROD_W-1:0] noise_prod_s1;
  logic [    BEAT_SAMPLES-1:0][   SCALED_SLICES-1:0][SCALED_PROD_W-1:0] scaled_prod_s3;
  // The low bits of the sums lie below the 12-bit fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    BEAT_SAMPLES-1:0][NOISE_GAIN_SUM_W-1:0]                    noise_gain_sum;
  logic [    BEAT_SAMPLES-1:0][ THRESHOLD_SUM_W-1:0]                    threshold_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    BEAT_SAMPLES-1:0][    NOISE_GAIN_W-1:0]                    scaled_s2;

  // Noise and factor are fixed for a gate. Each product has its own copy of
  // the factor and each bin its own copy of the noise, so that no bit drives
  // more than one multiplier, and dont_touch keeps the copies apart.
  (* dont_touch = "true" *)
  logic [    BEAT_SAMPLES-1:0][    LANE_NOISE_W-1:0]                    noise_q;
  (* dont_touch = "true" *)
  logic [    BEAT_SAMPLES-1:0][   SCALED_SLICES-1:0][     FACTOR_W-1:0] factor_q;

  always_ff @(posedge clk) begin
    if (line_thr_start) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        noise_q[slot] <= mfilt_thr_noise;
        for (int slice = 0; slice < SCALED_SLICES; slice++) begin
          factor_q[slot][slice] <= regs_thr_factor;
        end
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

  always_comb begin
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      noise_slice[slot] = (NOISE_SLICES * PROD_SLICE_W)'(noise_q[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (line_thr_valid) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        for (int slice = 0; slice < NOISE_SLICES; slice++) begin
          noise_prod_s1[slot][slice] <= NOISE_PROD_W'(noise_slice[slot][slice])
                                        * NOISE_PROD_W'(line_thr_gain[slot]);
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      noise_gain_sum[slot] = NOISE_GAIN_SUM_W'(noise_prod_s1[slot][0][NOISE_PROD_W-1:PROD_SLICE_W]);
      for (int slice = 1; slice < NOISE_SLICES; slice++) begin
        noise_gain_sum[slot] = noise_gain_sum[slot] + (NOISE_GAIN_SUM_W'(noise_prod_s1[slot][slice])
                                                      << ((slice - 1) * PROD_SLICE_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        scaled_s2[slot] <= NOISE_GAIN_W'(noise_gain_sum[slot] >> SUM_SHIFT);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scaled noise times factor
  // --------------------------------------------------------------------------

  always_comb begin
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      scaled_slice[slot] = (SCALED_SLICES * PROD_SLICE_W)'(scaled_s2[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        for (int slice = 0; slice < SCALED_SLICES; slice++) begin
          scaled_prod_s3[slot][slice] <= SCALED_PROD_W'(scaled_slice[slot][slice])
                                         * SCALED_PROD_W'(factor_q[slot][slice]);
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
      threshold_sum[slot] = THRESHOLD_SUM_W'(scaled_prod_s3[slot][0][SCALED_PROD_W-1:PROD_SLICE_W]);
      for (int slice = 1; slice < SCALED_SLICES; slice++) begin
        threshold_sum[slot] = threshold_sum[slot] + (THRESHOLD_SUM_W'(scaled_prod_s3[slot][slice])
                                                    << ((slice - 1) * PROD_SLICE_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        thr_resid_threshold_s4[slot] <= THRESHOLD_W'(threshold_sum[slot] >> SUM_SHIFT);
      end
    end
  end

endmodule
