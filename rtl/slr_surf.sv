// ============================================================================
// slr_surf.sv : surface detector
// ============================================================================

module slr_surf
  import slr_pkg::*;
  import slr_surf_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Only the surface settings are read from the processing set
    /* verilator lint_off UNUSEDSIGNAL */
    input  proc_set_t                    regs_surf_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         mfilt_surf_valid,
    input  filt_beat_t                   mfilt_surf_beat,
    input  lane_desc_t                   mfilt_surf_desc,
    output logic                         surf_regs_valid,
    output surf_result_t                 surf_regs_result,
    // Surface decision per lane for the bottom search
    output surf_start_t  [NUM_LANES-1:0] surf_bottom_start
);

  localparam logic [WINDOW_W-1:0] WINDOW_MAX = WINDOW_W'(SURF_WINDOW_MAX);

  typedef struct packed {
    logic [NUM_LANES-1:0][LANE_NOISE_W-1:0] noise;
    logic [NUM_LANES-1:0][FACTOR_W-1:0]     factor;
    logic [GAIN_W-1:0]                      nir_gain;
    logic [WINDOW_W-1:0]                    window;
    logic [NUM_LANES-1:0][OFFSET_W-1:0]     offset;
    logic [TAIL_WEIGHT_W-1:0]               tail_weight;
    logic [TAIL_DISTANCE_W-1:0]             tail_distance;
  } gate_set_t;

  typedef struct packed {
    logic                                                       first;
    logic                                                       last;
    logic [NUM_LANES-1:0][BEAT_SAMPLES-1:0][FILT_W-1:0] sample;
    logic [NUM_LANES-1:0][BEAT_SAMPLES-1:0]                     clip;
  } beat_t;

  logic                                                       gate_start;
  gate_set_t                                                  gate_set_new;
  gate_set_t                                                  gate_set_q;
  logic       [   NUM_LANES-1:0][LANE_NOISE_W-1:0]            thr_noise;
  logic       [   NUM_LANES-1:0][    FACTOR_W-1:0]            thr_factor;
  logic       [      GAIN_W-1:0]                              thr_nir_gain;

  logic       [  THR_STAGES-1:0]                              beat_valid_q;
  beat_t      [  THR_STAGES-1:0]                              beat_q;

  logic       [BEAT_SAMPLES-1:0][       THR_W-1:0]            green_threshold_s5;
  logic       [             0:0][       THR_W-1:0]            nir_threshold_s5;

  logic       [    WINDOW_W-1:0]                              surf_lane_window;
  logic       [   NUM_LANES-1:0][TAIL_WEIGHT_W-1:0]           surf_lane_tail_weight;
  logic       [   NUM_LANES-1:0][TAIL_DISTANCE_W-1:0]         surf_lane_tail_distance;
  logic       [   NUM_LANES-1:0][BEAT_SAMPLES-1:0][THR_W-1:0] surf_lane_threshold_s5;
  logic       [   NUM_LANES-1:0]                              lane_fit_valid_s8;
  surf_peak_t [   NUM_LANES-1:0]                              lane_fit_peak_s8;

  // --------------------------------------------------------------------------
  // Gate settings
  // --------------------------------------------------------------------------

  // The first beat uses the settings and noise as they arrive. Later beats
  // and the fit use the copy taken with the first beat.
  assign gate_start = mfilt_surf_valid && mfilt_surf_beat.first;

  always_comb begin
    gate_set_new.noise    = mfilt_surf_desc.noise;
    gate_set_new.factor   = regs_surf_settings.surf_factor;
    gate_set_new.nir_gain = regs_surf_settings.nir_gain;
    gate_set_new.offset   = regs_surf_settings.lane_offset;
    gate_set_new.tail_weight   = regs_surf_settings.tail_weight;
    gate_set_new.tail_distance = regs_surf_settings.tail_distance;
    if (regs_surf_settings.surf_window == '0) begin
      gate_set_new.window = WINDOW_W'(1);
    end else if (regs_surf_settings.surf_window > WINDOW_MAX) begin
      gate_set_new.window = WINDOW_MAX;
    end else begin
      gate_set_new.window = regs_surf_settings.surf_window;
    end
  end

  always_ff @(posedge clk) begin
    if (gate_start) begin
      gate_set_q <= gate_set_new;
    end
  end

  assign thr_noise        = gate_start ? gate_set_new.noise : gate_set_q.noise;
  assign thr_factor       = gate_start ? gate_set_new.factor : gate_set_q.factor;
  assign thr_nir_gain     = gate_start ? gate_set_new.nir_gain : gate_set_q.nir_gain;
  assign surf_lane_window = gate_set_q.window;

  // Only the green lane has a tail correction
  always_comb begin
    surf_lane_tail_weight[LANE_GREEN]   = gate_set_q.tail_weight;
    surf_lane_tail_distance[LANE_GREEN] = gate_set_q.tail_distance;
    surf_lane_tail_weight[LANE_NIR]     = '0;
    surf_lane_tail_distance[LANE_NIR]   = '0;
  end

  // --------------------------------------------------------------------------
  // Thresholds, stages 1 to 5
  // --------------------------------------------------------------------------

  slr_surf_thr #(
      .BINS(BEAT_SAMPLES)
  ) u_thr_green (
      .clk                  (clk),
      .rst_n                (rst_n),
      .surf_thr_valid       (mfilt_surf_valid),
      .surf_thr_noise       (thr_noise[LANE_GREEN]),
      .surf_thr_gain        (mfilt_surf_beat.green_gain),
      .surf_thr_factor      (thr_factor[LANE_GREEN]),
      .thr_surf_threshold_s5(green_threshold_s5)
  );

  slr_surf_thr #(
      .BINS(1)
  ) u_thr_nir (
      .clk                  (clk),
      .rst_n                (rst_n),
      .surf_thr_valid       (mfilt_surf_valid),
      .surf_thr_noise       (thr_noise[LANE_NIR]),
      .surf_thr_gain        (thr_nir_gain),
      .surf_thr_factor      (thr_factor[LANE_NIR]),
      .thr_surf_threshold_s5(nir_threshold_s5)
  );

  // Beat delay to meet the thresholds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= '0;
    end else begin
      beat_valid_q <= {beat_valid_q[THR_STAGES-2:0], mfilt_surf_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (mfilt_surf_valid) begin
      beat_q[0].first  <= mfilt_surf_beat.first;
      beat_q[0].last   <= mfilt_surf_beat.last;
      beat_q[0].sample <= mfilt_surf_beat.sample;
      beat_q[0].clip   <= mfilt_surf_beat.clip;
    end
    for (int stage = 1; stage < THR_STAGES; stage++) begin
      if (beat_valid_q[stage-1]) begin
        beat_q[stage] <= beat_q[stage-1];
      end
    end
  end

  always_comb begin
    surf_lane_threshold_s5[LANE_GREEN] = green_threshold_s5;
    surf_lane_threshold_s5[LANE_NIR]   = {BEAT_SAMPLES{nir_threshold_s5[0]}};
  end

  // --------------------------------------------------------------------------
  // Lane search, stages 6 to 8
  // --------------------------------------------------------------------------

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    slr_surf_lane u_lane (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .surf_lane_window      (surf_lane_window),
        .surf_lane_tail_weight (surf_lane_tail_weight[lane]),
        .surf_lane_tail_distance(surf_lane_tail_distance[lane]),
        .surf_lane_valid_s5    (beat_valid_q[THR_STAGES-1]),
        .surf_lane_first_s5    (beat_q[THR_STAGES-1].first),
        .surf_lane_last_s5     (beat_q[THR_STAGES-1].last),
        .surf_lane_sample_s5   (beat_q[THR_STAGES-1].sample[lane]),
        .surf_lane_clip_s5     (beat_q[THR_STAGES-1].clip[lane]),
        .surf_lane_threshold_s5(surf_lane_threshold_s5[lane]),
        .lane_fit_valid_s8     (lane_fit_valid_s8[lane]),
        .lane_fit_peak_s8      (lane_fit_peak_s8[lane]),
        .lane_bottom_start     (surf_bottom_start[lane])
    );
  end

  // --------------------------------------------------------------------------
  // Fit and result
  // --------------------------------------------------------------------------

  slr_surf_fit u_fit (
      .clk              (clk),
      .rst_n            (rst_n),
      .surf_fit_offset  (gate_set_q.offset),
      .surf_fit_distance(gate_set_q.tail_distance),
      .lane_fit_valid_s8(&lane_fit_valid_s8),
      .lane_fit_peak_s8 (lane_fit_peak_s8),
      .fit_surf_valid   (surf_regs_valid),
      .fit_surf_result  (surf_regs_result)
  );

endmodule
