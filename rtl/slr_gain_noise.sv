// ============================================================================
// slr_gain_noise.sv : lane noise from channel noise sums
// ============================================================================

module slr_gain_noise
  import slr_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic       [CHANNELS-1:0][WEIGHT_W-1:0] weight,
    input  logic       [ SHIFT_W-1:0]               combine_shift,
    input  logic                                    desc_valid,
    input  acc_desc_t                               desc,
    output lane_desc_t                              noise
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------

  localparam int unsigned GREEN_CHANNELS = CHANNELS - 1;
  localparam int unsigned TREE_LEVELS = 3;
  localparam int unsigned TREE_LEAVES = 2 ** TREE_LEVELS;
  localparam int unsigned ROOT_W = 16;
  localparam int unsigned ROOT_FRAC_W = 15;
  localparam int unsigned PRODUCT_W = NOISE_SUM_W + WEIGHT_W;
  localparam int unsigned NOISE_SPLIT_W = NOISE_SUM_W / 2;
  localparam int unsigned WEIGHTED_W = NOISE_SUM_W - NOISE_SPLIT_W + WEIGHT_W;
  localparam int unsigned TOTAL_W = PRODUCT_W + TREE_LEVELS;
  localparam int unsigned CHUNKS = 3;
  localparam int unsigned CHUNK_W = TOTAL_W / CHUNKS;
  localparam int unsigned ROOT_SPLIT_W = ROOT_W / 2;
  localparam int unsigned ROOT_PART_W = CHUNK_W + ROOT_SPLIT_W;
  localparam int unsigned PART_W = CHUNK_W + ROOT_W;
  localparam int unsigned SUM_HIGH_W = TOTAL_W + ROOT_W - CHUNK_W;
  localparam int unsigned SCALED_W = TOTAL_W + ROOT_W - ROOT_FRAC_W;
  localparam int unsigned STAGES = 8;

  localparam logic [LANE_NOISE_W-1:0] NOISE_MAX = '1;

  if (CHUNKS * CHUNK_W != TOTAL_W || ROOT_FRAC_W < CHUNK_W) begin : g_bad_chunks
    $error("slr_gain_noise: the root product is not split evenly");
  end

  if (GREEN_CHANNELS > TREE_LEAVES || GREEN_CHANNELS < 1) begin : g_bad_channels
    $error("slr_gain_noise: %0d green channels do not fit the tree", GREEN_CHANNELS);
  end

  // --------------------------------------------------------------------------
  // Inverse square root of the shot count
  // --------------------------------------------------------------------------

  // R(n) = round(32768 / sqrt(n)) for n = 1 to 64, rounded half up, and
  // R(0) = 0. Counts above 64 cannot occur and also give 0.
  function automatic logic [ROOT_W-1:0] shot_root(input logic [COUNT_W-1:0] count);
    case (count)
      7'd0:    shot_root = 16'd0;
      7'd1:    shot_root = 16'd32768;
      7'd2:    shot_root = 16'd23170;
      7'd3:    shot_root = 16'd18919;
      7'd4:    shot_root = 16'd16384;
      7'd5:    shot_root = 16'd14654;
      7'd6:    shot_root = 16'd13377;
      7'd7:    shot_root = 16'd12385;
      7'd8:    shot_root = 16'd11585;
      7'd9:    shot_root = 16'd10923;
      7'd10:   shot_root = 16'd10362;
      7'd11:   shot_root = 16'd9880;
      7'd12:   shot_root = 16'd9459;
      7'd13:   shot_root = 16'd9088;
      7'd14:   shot_root = 16'd8758;
      7'd15:   shot_root = 16'd8461;
      7'd16:   shot_root = 16'd8192;
      7'd17:   shot_root = 16'd7947;
      7'd18:   shot_root = 16'd7723;
      7'd19:   shot_root = 16'd7517;
      7'd20:   shot_root = 16'd7327;
      7'd21:   shot_root = 16'd7151;
      7'd22:   shot_root = 16'd6986;
      7'd23:   shot_root = 16'd6833;
      7'd24:   shot_root = 16'd6689;
      7'd25:   shot_root = 16'd6554;
      7'd26:   shot_root = 16'd6426;
      7'd27:   shot_root = 16'd6306;
      7'd28:   shot_root = 16'd6193;
      7'd29:   shot_root = 16'd6085;
      7'd30:   shot_root = 16'd5983;
      7'd31:   shot_root = 16'd5885;
      7'd32:   shot_root = 16'd5793;
      7'd33:   shot_root = 16'd5704;
      7'd34:   shot_root = 16'd5620;
      7'd35:   shot_root = 16'd5539;
      7'd36:   shot_root = 16'd5461;
      7'd37:   shot_root = 16'd5387;
      7'd38:   shot_root = 16'd5316;
      7'd39:   shot_root = 16'd5247;
      7'd40:   shot_root = 16'd5181;
      7'd41:   shot_root = 16'd5118;
      7'd42:   shot_root = 16'd5056;
      7'd43:   shot_root = 16'd4997;
      7'd44:   shot_root = 16'd4940;
      7'd45:   shot_root = 16'd4885;
      7'd46:   shot_root = 16'd4831;
      7'd47:   shot_root = 16'd4780;
      7'd48:   shot_root = 16'd4730;
      7'd49:   shot_root = 16'd4681;
      7'd50:   shot_root = 16'd4634;
      7'd51:   shot_root = 16'd4588;
      7'd52:   shot_root = 16'd4544;
      7'd53:   shot_root = 16'd4501;
      7'd54:   shot_root = 16'd4459;
      7'd55:   shot_root = 16'd4418;
      7'd56:   shot_root = 16'd4379;
      7'd57:   shot_root = 16'd4340;
      7'd58:   shot_root = 16'd4303;
      7'd59:   shot_root = 16'd4266;
      7'd60:   shot_root = 16'd4230;
      7'd61:   shot_root = 16'd4196;
      7'd62:   shot_root = 16'd4162;
      7'd63:   shot_root = 16'd4128;
      7'd64:   shot_root = 16'd4096;
      default: shot_root = 16'd0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Stage valids
  // --------------------------------------------------------------------------

  logic [STAGES-1:1] stage_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:1], desc_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: weighted noise sums in two partial products, root lookup
  // --------------------------------------------------------------------------

  // Each noise sum is split into its high and low halves, so each partial
  // product is 11 x 8. Stage 2 puts the halves back together.
  logic [NOISE_SUM_W-NOISE_SPLIT_W-1:0] noise_high           [   CHANNELS];
  logic [            NOISE_SPLIT_W-1:0] noise_low            [   CHANNELS];
  logic [               WEIGHTED_W-1:0] green_high_product_s1[TREE_LEAVES];
  logic [               WEIGHTED_W-1:0] green_low_product_s1 [TREE_LEAVES];
  logic [               WEIGHTED_W-1:0] nir_high_product_s1;
  logic [               WEIGHTED_W-1:0] nir_low_product_s1;
  logic [                   ROOT_W-1:0] root_s1;

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      noise_high[ch] = desc.noise_sum[ch][NOISE_SUM_W-1:NOISE_SPLIT_W];
      noise_low[ch]  = desc.noise_sum[ch][NOISE_SPLIT_W-1:0];
    end
  end

  for (genvar leaf = 0; leaf < TREE_LEAVES; leaf++) begin : g_green_product
    if (leaf < GREEN_CHANNELS) begin : g_channel
      localparam int unsigned CHANNEL = (leaf < NIR_CHANNEL) ? leaf : leaf + 1;

      always_ff @(posedge clk) begin
        if (desc_valid) begin
          green_high_product_s1[leaf] <= weight[CHANNEL] * noise_high[CHANNEL];
          green_low_product_s1[leaf]  <= weight[CHANNEL] * noise_low[CHANNEL];
        end
      end
    end else begin : g_empty
      assign green_high_product_s1[leaf] = '0;
      assign green_low_product_s1[leaf]  = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_valid) begin
      nir_high_product_s1 <= weight[NIR_CHANNEL] * noise_high[NIR_CHANNEL];
      nir_low_product_s1  <= weight[NIR_CHANNEL] * noise_low[NIR_CHANNEL];
      root_s1             <= shot_root(desc.count);
    end
  end

  // --------------------------------------------------------------------------
  // Stages 2 to 4: green adder tree
  // --------------------------------------------------------------------------

  logic [PRODUCT_W-1:0]                            green_product  [TREE_LEAVES];
  logic [PRODUCT_W-1:0]                            nir_product;
  logic [          3:0][  PRODUCT_W:0]             green_sum_s2;
  logic [          1:0][PRODUCT_W+1:0]             green_sum_s3;
  logic [PRODUCT_W-1:0]                            nir_product_s2;
  logic [PRODUCT_W-1:0]                            nir_product_s3;
  logic [   ROOT_W-1:0]                            root_s2;
  logic [   ROOT_W-1:0]                            root_s3;
  logic [NUM_LANES-1:0][  TOTAL_W-1:0]             total_s4;

  // Each chunk product of each lane takes its own copy of the root, so a
  // root bit drives one multiplier. dont_touch stops synthesis from joining
  // the equal copies back into one high fan-out register.
  (* dont_touch = "true" *)
  logic [NUM_LANES-1:0][   CHUNKS-1:0][ROOT_W-1:0] root_s4;

  always_comb begin
    for (int leaf = 0; leaf < TREE_LEAVES; leaf++) begin
      green_product[leaf] = (PRODUCT_W'(green_high_product_s1[leaf]) << NOISE_SPLIT_W)
          + PRODUCT_W'(green_low_product_s1[leaf]);
    end
    nir_product = (PRODUCT_W'(nir_high_product_s1) << NOISE_SPLIT_W)
        + PRODUCT_W'(nir_low_product_s1);
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      for (int node = 0; node < 4; node++) begin
        green_sum_s2[node] <= (PRODUCT_W + 1)'(green_product[2*node])
            + (PRODUCT_W + 1)'(green_product[2*node+1]);
      end
      nir_product_s2 <= nir_product;
      root_s2        <= root_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      for (int node = 0; node < 2; node++) begin
        green_sum_s3[node] <= (PRODUCT_W + 2)'(green_sum_s2[2*node])
            + (PRODUCT_W + 2)'(green_sum_s2[2*node+1]);
      end
      nir_product_s3 <= nir_product_s2;
      root_s3        <= root_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[3]) begin
      total_s4[LANE_GREEN] <= TOTAL_W'(green_sum_s3[0]) + TOTAL_W'(green_sum_s3[1]);
      total_s4[LANE_NIR]   <= TOTAL_W'(nir_product_s3);
      root_s4              <= {(NUM_LANES * CHUNKS) {root_s3}};
    end
  end

  // --------------------------------------------------------------------------
  // Stages 5 to 7: scale by the root in partial products
  // --------------------------------------------------------------------------

  // The total is split into three 11-bit chunks and the root into two bytes,
  // so each partial product of stage 5 is 11 x 8. Stage 6 forms the chunk
  // products, and stage 7 adds them above the lowest chunk's bits, which lie
  // below the 15 fraction bits of the root.
  logic [ROOT_PART_W-1:0] root_high_part_s5[NUM_LANES] [CHUNKS];
  logic [ROOT_PART_W-1:0] root_low_part_s5 [NUM_LANES] [CHUNKS];
  logic [     PART_W-1:0] part_s6          [NUM_LANES] [CHUNKS];
  logic [   SCALED_W-1:0] scaled_s7        [NUM_LANES];

  always_ff @(posedge clk) begin
    if (stage_valid_q[4]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int chunk = 0; chunk < CHUNKS; chunk++) begin
          root_high_part_s5[lane][chunk] <= total_s4[lane][chunk*CHUNK_W+:CHUNK_W]
              * root_s4[lane][chunk][ROOT_W-1:ROOT_SPLIT_W];
          root_low_part_s5[lane][chunk] <= total_s4[lane][chunk*CHUNK_W+:CHUNK_W]
              * root_s4[lane][chunk][ROOT_SPLIT_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[5]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int chunk = 0; chunk < CHUNKS; chunk++) begin
          part_s6[lane][chunk] <= (PART_W'(root_high_part_s5[lane][chunk]) << ROOT_SPLIT_W)
              + PART_W'(root_low_part_s5[lane][chunk]);
        end
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_root_sum
    logic [SUM_HIGH_W-1:0] sum_high;

    assign sum_high = (SUM_HIGH_W'(part_s6[lane][2]) << CHUNK_W) + SUM_HIGH_W'(part_s6[lane][1])
        + SUM_HIGH_W'(part_s6[lane][0] >> CHUNK_W);

    always_ff @(posedge clk) begin
      if (stage_valid_q[6]) begin
        scaled_s7[lane] <= SCALED_W'(sum_high >> (ROOT_FRAC_W - CHUNK_W));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 8: combine shift and limit
  // --------------------------------------------------------------------------

  logic [NUM_LANES-1:0][SCALED_W-1:0] shifted;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      shifted[lane] = scaled_s7[lane] >> combine_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[7]) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        noise.noise[lane] <= (shifted[lane] > SCALED_W'(NOISE_MAX)) ? NOISE_MAX
            : LANE_NOISE_W'(shifted[lane]);
      end
    end
  end

endmodule
