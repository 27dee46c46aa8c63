// ============================================================================
// slr_mfilt.sv : matched filter of the green and NIR lanes
// ============================================================================

module slr_mfilt
  import slr_pkg::*;
#(
    // Both lanes' samples of one beat
    localparam int unsigned PHASE_SAMPLE_W = NUM_LANES * BEAT_SAMPLES * LANE_W
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // The unit reads only the filter fields of the set
    /* verilator lint_off UNUSEDSIGNAL */
    input  proc_set_t                                         regs_mfilt_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              gain_mfilt_valid,
    input  lane_beat_t                                        gain_mfilt_beat,
    input  lane_desc_t                                        gain_mfilt_desc,
    input  logic       [BEAT_SAMPLES-1:0][PHASE_SAMPLE_W-1:0] gain_mfilt_phase_sample,
    output logic                                              mfilt_surf_valid,
    output filt_beat_t                                        mfilt_surf_beat,
    output lane_desc_t                                        mfilt_surf_desc
);

  // --------------------------------------------------------------------------
  // Window geometry and stages
  // --------------------------------------------------------------------------

  // Output bin b takes input bins b - 11 to b + 12. For the four bins of the
  // centre beat the window runs from the second bin of the third beat back
  // to the last bin of the third beat ahead.
  localparam int unsigned FILT_CENTRE = 11;
  localparam int unsigned WINDOW_BINS = TAPS + BEAT_SAMPLES - 1;
  localparam int unsigned NEWEST_BIN = WINDOW_BINS - BEAT_SAMPLES;
  localparam int unsigned AHEAD_BINS = TAPS - 1 - FILT_CENTRE + BEAT_SAMPLES - 1;
  localparam int unsigned LOOKAHEAD_BEATS = AHEAD_BINS / BEAT_SAMPLES;
  localparam int unsigned STAGES = 6;
  localparam int unsigned WINDOW_COPIES = 2;
  localparam int unsigned COPY_PHASES = BEAT_SAMPLES / WINDOW_COPIES;

  if ((AHEAD_BINS + 1) % BEAT_SAMPLES != 0 || WINDOW_BINS != FILT_CENTRE + AHEAD_BINS + 1
      || GATE_BEATS <= LOOKAHEAD_BEATS) begin : g_bad_window
    $error("slr_mfilt: the window does not end on a beat boundary");
  end

  if (COPY_PHASES * WINDOW_COPIES != BEAT_SAMPLES) begin : g_bad_copies
    $error("slr_mfilt: %0d window copies do not share the phases evenly", WINDOW_COPIES);
  end

  typedef struct packed {
    logic                                   first;
    logic                                   last;
    logic [NUM_LANES-1:0][BEAT_SAMPLES-1:0] clip;
    logic [BEAT_SAMPLES-1:0][GAIN_W-1:0]    green_gain;
  } beat_tag_t;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  // The unit keeps its own copy, taken in every cycle without a beat in the
  // unit. A gate is then filtered with the set that was active in the cycle
  // before its first beat, and the multipliers start from local flops. The
  // coefficient copies sit in the lanes, one for each phase.
  logic [LOOKAHEAD_BEATS:0]              lookahead_valid_q;
  logic [         STAGES:1]              stage_valid_q;
  logic                                  unit_busy;
  logic                                  settings_load;
  logic [    NUM_LANES-1:0][SHIFT_W-1:0] filt_shift_q;

  assign unit_busy     = gain_mfilt_valid || |lookahead_valid_q || |stage_valid_q;
  assign settings_load = !unit_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filt_shift_q <= '0;
    end else if (settings_load) begin
      filt_shift_q <= regs_mfilt_settings.filt_shift;
    end
  end

  // --------------------------------------------------------------------------
  // Look-ahead window
  // --------------------------------------------------------------------------

  // The window shifts one beat a cycle while any beat is still on its way to
  // the centre, with zeros behind the gate's last beat. A first beat clears
  // the older bins, which gives the zeros ahead of the gate.
  beat_tag_t lookahead_tag_q[LOOKAHEAD_BEATS+1];
  logic      window_shift;
  logic      window_clear;
  beat_tag_t input_tag;

  assign window_shift         = gain_mfilt_valid || |lookahead_valid_q;
  assign window_clear         = gain_mfilt_valid && gain_mfilt_beat.first;

  assign input_tag.first      = gain_mfilt_beat.first;
  assign input_tag.last       = gain_mfilt_beat.last;
  assign input_tag.clip       = gain_mfilt_beat.clip;
  assign input_tag.green_gain = gain_mfilt_beat.green_gain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookahead_valid_q <= '0;
    end else if (window_shift) begin
      lookahead_valid_q <= {gain_mfilt_valid, lookahead_valid_q[LOOKAHEAD_BEATS:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (window_shift) begin
      lookahead_tag_q[LOOKAHEAD_BEATS] <= input_tag;
      for (int beat = 0; beat < LOOKAHEAD_BEATS; beat++) begin
        lookahead_tag_q[beat] <= lookahead_tag_q[beat+1];
      end
    end
  end

  // Each copy of the window serves two phases and starts at the first bin
  // that they read, so a window bit drives the multipliers of two phases
  // only. dont_touch stops synthesis from joining the equal bins of the
  // copies back into one high fan-out register.
  //
  // The lanes form their products as the window shifts, from the value that
  // each bin takes at the shift. The oldest beat of the window is then never
  // read, and it is not kept.
  logic [   NUM_LANES-1:0][BEAT_SAMPLES-1:0][        TAPS-1:0][LANE_W-1:0] phase_window_next;
  logic [BEAT_SAMPLES-1:0][   NUM_LANES-1:0][BEAT_SAMPLES-1:0][LANE_W-1:0] phase_sample;
  logic [BEAT_SAMPLES-1:0][        TAPS-1:0]                               phase_window_zero;

  assign phase_sample = gain_mfilt_phase_sample;

  for (genvar copy = 0; copy < WINDOW_COPIES; copy++) begin : g_window
    localparam int unsigned FIRST_BIN = copy * COPY_PHASES;
    localparam int unsigned FIRST_KEPT = FIRST_BIN + BEAT_SAMPLES;

    (* dont_touch = "true" *)
    logic [NUM_LANES-1:0][WINDOW_BINS-1:FIRST_KEPT][LANE_W-1:0] window_q;

    always_ff @(posedge clk) begin
      if (window_shift) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          for (int bin = FIRST_KEPT; bin < NEWEST_BIN; bin++) begin
            window_q[lane][bin] <= window_clear ? '0 : window_q[lane][bin+BEAT_SAMPLES];
          end
          for (int bin = 0; bin < BEAT_SAMPLES; bin++) begin
            window_q[lane][NEWEST_BIN+bin] <=
                gain_mfilt_valid ? gain_mfilt_beat.sample[lane][bin] : '0;
          end
        end
      end
    end

    // Bin b takes bin b + 4 at a shift, or a sample of the input beat for
    // the newest beat. The products read the input from the phase's own
    // copy, which holds the same samples as the beat.
    for (genvar phase = FIRST_BIN; phase < FIRST_BIN + COPY_PHASES; phase++) begin : g_phase
      for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
        if (phase + tap < NEWEST_BIN) begin : g_older
          for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_window_lane
            assign phase_window_next[lane][phase][tap] = window_q[lane][phase+tap+BEAT_SAMPLES];
          end
          assign phase_window_zero[phase][tap] = window_clear;
        end else begin : g_newest
          for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_window_lane
            assign phase_window_next[lane][phase][tap] =
                phase_sample[phase][lane][phase+tap-NEWEST_BIN];
          end
          assign phase_window_zero[phase][tap] = !gain_mfilt_valid;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Filter stages
  // --------------------------------------------------------------------------

  logic      [STAGES:1] stage_load;
  beat_tag_t            stage_tag_q[STAGES+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-1:1], lookahead_valid_q[0]};
    end
  end

  assign stage_load     = {stage_valid_q[STAGES-1:1], lookahead_valid_q[0]};
  assign stage_tag_q[0] = lookahead_tag_q[0];

  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage_tag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_tag_q[stage] <= '0;
      end else if (stage_load[stage]) begin
        stage_tag_q[stage] <= stage_tag_q[stage-1];
      end
    end
  end

  logic [NUM_LANES-1:0][BEAT_SAMPLES-1:0][FILT_W-1:0] lane_filtered;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    slr_mfilt_lane #(
        .STAGES(STAGES)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .coef_load  (settings_load),
        .stage_load (stage_load),
        .window_load(window_shift),
        .window_next(phase_window_next[lane]),
        .window_zero(phase_window_zero),
        .coef       (regs_mfilt_settings.coef[lane]),
        .filt_shift (filt_shift_q[lane]),
        .filtered   (lane_filtered[lane])
    );
  end

  // --------------------------------------------------------------------------
  // Descriptor
  // --------------------------------------------------------------------------

  // Held from the first input beat and handed on with the first output beat
  lane_desc_t desc_q;
  lane_desc_t desc_out_q;

  always_ff @(posedge clk) begin
    if (window_clear) begin
      desc_q <= gain_mfilt_desc;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load[STAGES] && stage_tag_q[STAGES-1].first) begin
      desc_out_q <= desc_q;
    end
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------

  assign mfilt_surf_valid           = stage_valid_q[STAGES];
  assign mfilt_surf_desc            = desc_out_q;

  assign mfilt_surf_beat.first      = stage_tag_q[STAGES].first;
  assign mfilt_surf_beat.last       = stage_tag_q[STAGES].last;
  assign mfilt_surf_beat.sample     = lane_filtered;
  assign mfilt_surf_beat.clip       = stage_tag_q[STAGES].clip;
  assign mfilt_surf_beat.green_gain = stage_tag_q[STAGES].green_gain;

endmodule
