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

  // The noise is cut into slices of 4 bits and the scaled noise into slices
  // of 8, so that each product settles in one cycle. The lowest slice
  // product adds only its bits above the slice width, because no other
  // product reaches below that bit, and the rest of the 12-bit fraction is
  // dropped after the sum.
  localparam int unsigned NOISE_SLICES = (LANE_NOISE_W + NOISE_SLICE_W - 1) / NOISE_SLICE_W;
  localparam int unsigned SCALED_SLICES = (NOISE_GAIN_W + FACTOR_SLICE_W - 1) / FACTOR_SLICE_W;
  localparam int unsigned NOISE_PROD_W = NOISE_SLICE_W + GAIN_W;
  localparam int unsigned SCALED_PROD_W = FACTOR_SLICE_W + FACTOR_W;
  localparam int unsigned NOISE_GAIN_SUM_W = LANE_NOISE_W + GAIN_W - NOISE_SLICE_W;
  localparam int unsigned THR_SUM_W = NOISE_GAIN_W + FACTOR_W - FACTOR_SLICE_W;
  localparam int unsigned NOISE_SUM_SHIFT = THR_SHIFT - NOISE_SLICE_W;
  localparam int unsigned SCALED_SUM_SHIFT = THR_SHIFT - FACTOR_SLICE_W;

  if (THR_STAGES != 5) begin : g_bad_stages
    $error("slr_surf_thr: the threshold is built in 5 stages, not %0d", THR_STAGES);
  end

  logic [THR_STAGES-2:0] valid_q;

  logic [BINS-1:0][GAIN_W-1:0] gain_s1;
  logic [BINS-1:0][NOISE_SLICES-1:0][NOISE_SLICE_W-1:0] noise_slice;
  logic [BINS-1:0][NOISE_SLICES-1:0][NOISE_PROD_W-1:0] noise_prod_s2;
  logic [BINS-1:0][NOISE_GAIN_W-1:0] scaled_s3;
  logic [BINS-1:0][SCALED_SLICES-1:0][FACTOR_SLICE_W-1:0] scaled_slice;
  logic [BINS-1:0][SCALED_SLICES-1:0][SCALED_PROD_W-1:0] scaled_prod_s4;
  // The low bits of the sums lie below the 12-bit fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BINS-1:0][NOISE_GAIN_SUM_W-1:0] noise_gain_sum;
  logic [BINS-1:0][THR_SUM_W-1:0] thr_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // Each bin carries its own copy of the noise and the factor, and each
  // slice product its own copy of the factor, so a bit of either drives one
  // multiplier. dont_touch stops synthesis from joining the equal copies
  // back into one high fan-out register.
  (* dont_touch = "true" *)
  logic [BINS-1:0][LANE_NOISE_W-1:0] noise_s1;
  (* dont_touch = "true" *)
  logic [BINS-1:0][FACTOR_W-1:0] factor_s1;
  (* dont_touch = "true" *)
  logic [BINS-1:0][FACTOR_W-1:0] factor_s2;
  (* dont_touch = "true" *)
  logic [BINS-1:0][SCALED_SLICES-1:0][FACTOR_W-1:0] factor_s3;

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

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      noise_slice[b] = (NOISE_SLICES * NOISE_SLICE_W)'(noise_s1[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      factor_s2 <= factor_s1;
      for (int b = 0; b < BINS; b++) begin
        for (int slice = 0; slice < NOISE_SLICES; slice++) begin
          noise_prod_s2[b][slice] <= NOISE_PROD_W'(noise_slice[b][slice])
                                     * NOISE_PROD_W'(gain_s1[b]);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      noise_gain_sum[b] = NOISE_GAIN_SUM_W'(noise_prod_s2[b][0][NOISE_PROD_W-1:NOISE_SLICE_W]);
      for (int slice = 1; slice < NOISE_SLICES; slice++) begin
        noise_gain_sum[b] = noise_gain_sum[b] + (NOISE_GAIN_SUM_W'(noise_prod_s2[b][slice])
                                                 << ((slice - 1) * NOISE_SLICE_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int b = 0; b < BINS; b++) begin
        scaled_s3[b] <= NOISE_GAIN_W'(noise_gain_sum[b] >> NOISE_SUM_SHIFT);
        for (int slice = 0; slice < SCALED_SLICES; slice++) begin
          factor_s3[b][slice] <= factor_s2[b];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scaled noise times factor
  // --------------------------------------------------------------------------

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      scaled_slice[b] = (SCALED_SLICES * FACTOR_SLICE_W)'(scaled_s3[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int b = 0; b < BINS; b++) begin
        for (int slice = 0; slice < SCALED_SLICES; slice++) begin
          scaled_prod_s4[b][slice] <= SCALED_PROD_W'(scaled_slice[b][slice])
                                      * SCALED_PROD_W'(factor_s3[b][slice]);
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BINS; b++) begin
      thr_sum[b] = THR_SUM_W'(scaled_prod_s4[b][0][SCALED_PROD_W-1:FACTOR_SLICE_W]);
      for (int slice = 1; slice < SCALED_SLICES; slice++) begin
        thr_sum[b] = thr_sum[b] + (THR_SUM_W'(scaled_prod_s4[b][slice])
                                   << ((slice - 1) * FACTOR_SLICE_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int b = 0; b < BINS; b++) begin
        thr_surf_threshold_s5[b] <= THR_W'(thr_sum[b] >> SCALED_SUM_SHIFT);
      end
    end
  end

endmodule
