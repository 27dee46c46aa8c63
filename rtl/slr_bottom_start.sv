// ============================================================================
// slr_bottom_start.sv : start bin, start lane and start phase
// ============================================================================

module slr_bottom_start
  import slr_pkg::*;
  import slr_bottom_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            line_start_gate,
    input  logic signed [   SHIFT_BINS_W-1:0]               regs_start_shift,
    input  logic signed [ ORIGIN_SHIFT_W-1:0]               regs_start_origin_shift,
    input  logic        [         LEAD_W-1:0]               regs_start_lead,
    input  logic                                            regs_start_phase,
    input  logic        [        BLANK_W-1:0]               regs_start_blank,
    input  logic        [      NUM_LANES-1:0][OFFSET_W-1:0] regs_start_offset,
    input  logic        [  TAIL_WEIGHT_W-1:0]               regs_start_tail_weight,
    input  logic        [TAIL_DISTANCE_W-1:0]               regs_start_tail_distance,
    input  surf_start_t [      NUM_LANES-1:0]               surf_start_event,
    input  logic                                            line_start_event_valid,
    input  logic        [    GATE_BEAT_W-1:0]               line_start_event_beat,
    input  logic        [   GATE_CYCLE_W-1:0]               line_start_cycle,
    input  fit_sample_t                                     line_start_sample,
    output logic                                            start_found,
    output logic        [     LANE_IDX_W-1:0]               start_lane,
    output logic        [     GATE_BIN_W-1:0]               start_bin,
    output logic        [       REGION_W-1:0]               start_region,
    output logic                                            start_phase_ready,
    output phase_t                                          start_phase
);

  localparam int unsigned LIMIT_W = GATE_BIN_W + 1;
  localparam int unsigned START_SUM_W = GATE_BIN_W + 2;
  localparam logic [LIMIT_W-1:0] LIMIT_LAST = LIMIT_W'(GATE_SAMPLES - 1);
  localparam logic [GATE_BEAT_W-1:0] LAST_BEAT = GATE_BEAT_W'(GATE_BEATS - 1);
  localparam logic signed [START_SUM_W-1:0] SUM_LAST = START_SUM_W'(GATE_SAMPLES - 1);
  localparam int unsigned ORIGIN_W = GATE_BIN_W + 1;
  localparam int unsigned AGE_W = GATE_CYCLE_W + 1;
  localparam int unsigned TAIL_BIN_W = GATE_BIN_W + 1;
  localparam logic [TAIL_BIN_W-1:0] TAIL_BIN_LAST = TAIL_BIN_W'(GATE_SAMPLES - 1);
  localparam logic signed [PHASE_SUM_W-1:0] POS_HIGH = PHASE_SUM_W'((1 << POS_W) - 1);
  localparam logic signed [PHASE_SUM_W-1:0] PHASE_HIGH = PHASE_SUM_W'(PHASE_LIMIT);
  localparam logic signed [PHASE_SUM_W-1:0] PHASE_LOW = -PHASE_SUM_W'(PHASE_LIMIT);
  localparam int unsigned RISE_BIN_W = GATE_BIN_W + 1;
  localparam int unsigned RISE_EXCESS_W = $clog2(RISE_REACH);
  localparam int unsigned RISE_TEST_W = FILT_W + 10;
  localparam logic signed [RISE_TEST_W-1:0] RISE_HIGH_WEIGHT = RISE_TEST_W'(255 - RISE_FRACTION);
  localparam logic signed [RISE_TEST_W-1:0] RISE_LOW_WEIGHT = RISE_TEST_W'(RISE_FRACTION + 1);
  localparam logic signed [PHASE_SUM_W-1:0] RISE_BASE = PHASE_SUM_W'(RISE_FRACTION);
  localparam logic signed [PHASE_SUM_W-1:0] RISE_BORROW_BASE = PHASE_SUM_W'(RISE_FRACTION + 256);
  localparam logic [RISE_BIN_W-1:0] RISE_BIN_LAST = RISE_BIN_W'(GATE_SAMPLES - 1);

  if (TAIL_REACH_BEATS > SURF_START_LATENCY) begin : g_bad_tail_reach
    $error("slr_bottom_start: the green tail bin can arrive after the pulse");
  end

  if (TAIL_SPLIT_W < TAIL_WEIGHT_W) begin : g_bad_tail_split
    $error("slr_bottom_start: the low tail half must hold the tail weight's shift");
  end

  if (GREEN_FRAC_LIMIT != (1 << FRAC_W) - 1) begin : g_bad_green_limit
    $error("slr_bottom_start: the green fraction limit is the divider's saturation");
  end

  if (RISE_SPAN > 1 << RISE_GAP_W || RISE_REACH != 1 << RISE_EXCESS_W
      || RISE_FRACTION > 255) begin : g_bad_rise
    $error("slr_bottom_start: the edge span, reach or fraction does not fit its field");
  end

  // Fit of one lane, from its samples to the divider
  typedef struct packed {
    logic                     inner;
    logic signed [FILT_W-1:0] left;
    logic signed [FILT_W-1:0] peak;
    logic signed [FILT_W-1:0] right;
    logic signed [FILT_W-1:0] tail;
    logic [GATE_BIN_W-1:0]    bin;
    logic [ORIGIN_W-1:0]      origin;
  } fit_samples_t;

  typedef struct packed {
    logic                             inner;
    logic signed [TAIL_HIGH_W-1:0]    tail_high;
    logic [TAIL_LOW_W-1:0]            tail_low;
    logic signed [SURF_NUM_W-1:0]     difference;
    logic signed [SURF_DIVISOR_W-1:0] den_half;
    logic signed [PHASE_SUM_W-1:0]    base;
    logic signed [PHASE_SUM_W-1:0]    origin;
  } fit_terms_t;

  // Green rising edge, y(m - 2) to y(m - 6) beside the fit's y(m - 1) and
  // y(m), and which of bins m - 1 to m - 6 lie in the gate
  typedef struct packed {
    logic [RISE_SPAN:2][FILT_W-1:0] level;
    logic [RISE_SPAN:1]             in_gate;
  } rise_samples_t;

  // Edge bin e = m - gap with y(e), y(e - 1), h, and m + 4 - k
  typedef struct packed {
    logic                     found;
    logic [RISE_GAP_W-1:0]    gap;
    logic signed [FILT_W-1:0] high;
    logic signed [FILT_W-1:0] low;
    logic signed [FILT_W-1:0] level;
    logic [RISE_BIN_W-1:0]    reach;
  } rise_pick_t;

  typedef struct packed {
    logic                  found;
    logic [GATE_BIN_W-1:0] bin;
  } rise_start_t;

  // Phase offsets from the position base, for a position that is inside,
  // below and above its range
  typedef struct packed {
    logic                          use_fit;
    logic                          rise;
    logic                          negative;
    logic [SURF_DIVIDEND_W-1:0]    dividend;
    logic [SURF_DIVISOR_W-1:0]     divisor;
    logic signed [PHASE_SUM_W-1:0] base;
    logic signed [PHASE_SUM_W-1:0] phase_base;
    logic signed [PHASE_SUM_W-1:0] phase_low;
    logic signed [PHASE_SUM_W-1:0] phase_high;
  } fit_operands_t;

  logic                                            green_seen_q;
  logic          [ GATE_BIN_W-1:0]                 green_bin_q;
  logic          [ GATE_BIN_W-1:0]                 green_decision_q;
  logic                                            found_q;
  logic          [ LANE_IDX_W-1:0]                 lane_q;
  logic          [ GATE_BIN_W-1:0]                 bin_q;
  logic          [   REGION_W-1:0]                 region_q;

  logic          [  NUM_LANES-1:0]                 pulse;
  logic          [  NUM_LANES-1:0][GATE_BIN_W-1:0] pulse_bin;
  logic          [  NUM_LANES-1:0][GATE_BIN_W-1:0] pulse_decision;
  logic                                            green_seen;
  logic          [ GATE_BIN_W-1:0]                 green_bin;
  logic          [ GATE_BIN_W-1:0]                 green_decision;
  logic          [ GATE_BIN_W-1:0]                 green_start;
  logic          [    LIMIT_W-1:0]                 green_wait_end;
  logic          [GATE_BEAT_W-1:0]                 green_limit_beat;
  logic signed   [START_SUM_W-1:0]                 nir_sum;
  logic          [ GATE_BIN_W-1:0]                 nir_start;
  logic          [   ORIGIN_W-1:0]                 nir_origin_sum;
  logic          [   ORIGIN_W-1:0]                 nir_origin;
  logic                                            take_nir;
  logic                                            take_green;
  logic                                            green_wait;
  logic                                            green_wait_q;
  logic                                            green_ready;
  logic                                            rise_mode;
  logic                                            rise_ready_q;

  logic          [  NUM_LANES-1:0][  ORIGIN_W-1:0] lane_origin;
  logic          [  NUM_LANES-1:0]                 fit_valid_s1;
  logic          [  NUM_LANES-1:0]                 fit_valid_s2;
  logic          [  NUM_LANES-1:0]                 fit_valid_s3;
  fit_samples_t  [  NUM_LANES-1:0]                 fit_samples_next;
  fit_samples_t  [  NUM_LANES-1:0]                 fit_samples_s1;
  rise_samples_t                                   rise_samples_next;
  rise_samples_t                                   rise_samples_s1;
  rise_pick_t                                      rise_pick_next;
  rise_pick_t                                      rise_pick_s2;
  rise_start_t                                     rise_start_next;
  rise_start_t                                     rise_start_s3;
  fit_terms_t    [  NUM_LANES-1:0]                 fit_terms_next;
  fit_terms_t    [  NUM_LANES-1:0]                 fit_terms_s2;
  fit_operands_t [  NUM_LANES-1:0]                 fit_operands_next;
  fit_operands_t [  NUM_LANES-1:0]                 fit_operands_s3;
  logic          [  NUM_LANES-1:0]                 div_out_valid;
  logic          [  NUM_LANES-1:0][    FRAC_W-1:0] div_out_quotient;
  logic          [  NUM_LANES-1:0]                 sum_valid_s1;
  phase_sums_t   [  NUM_LANES-1:0]                 phase_sums_next;
  phase_sums_t   [  NUM_LANES-1:0]                 phase_sums_s1;
  logic          [  NUM_LANES-1:0]                 phase_ready_q;
  phase_t        [  NUM_LANES-1:0]                 phase_next;
  phase_t        [  NUM_LANES-1:0]                 phase_q;
  phase_t                                          start_phase_q;

  // --------------------------------------------------------------------------
  // Start rule
  // --------------------------------------------------------------------------

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      pulse[lane]          = surf_start_event[lane].valid;
      pulse_bin[lane]      = GATE_BIN_W'(surf_start_event[lane].bin);
      pulse_decision[lane] = GATE_BIN_W'(surf_start_event[lane].decision_bin);
    end

    green_seen = green_seen_q || pulse[LANE_GREEN];
    green_bin = pulse[LANE_GREEN] ? pulse_bin[LANE_GREEN] : green_bin_q;
    green_decision = pulse[LANE_GREEN] ? pulse_decision[LANE_GREEN] : green_decision_q;
    green_start = (green_bin > GATE_BIN_W'(regs_start_lead))
                  ? green_bin - GATE_BIN_W'(regs_start_lead) : '0;
    if (rise_mode && rise_start_s3.found) begin
      green_start = rise_start_s3.bin;
    end

    // NIR decisions up to 16 bins after the green one still take the NIR
    // lane, so the green start waits until those pulses are in.
    green_wait_end = LIMIT_W'(green_decision) + LIMIT_W'(NIR_WAIT_BINS);
    green_limit_beat = (green_wait_end > LIMIT_LAST) ? LAST_BEAT
                                                     : green_wait_end[GATE_BIN_W-1:SLOT_W];

    // A start from the rising edge also waits for the edge search, which
    // ends after the NIR wait when the green decision lies in the last 16
    // bins. The wait is then held past the gate's last event.
    green_wait = line_start_event_valid && line_start_event_beat >= green_limit_beat;
    green_ready = !rise_mode || rise_ready_q;
    take_nir = pulse[LANE_NIR]
               && (!green_seen || LIMIT_W'(pulse_decision[LANE_NIR]) <= green_wait_end);
    take_green = !take_nir && green_seen && (green_wait || green_wait_q) && green_ready;

    // NIR surface moved into the green lane, and the phase origin k bins
    // after it from a second sum, so that no add follows the clamp. The
    // origin sum is used only inside the gate, where it needs no sign.
    nir_sum = signed'(START_SUM_W'(pulse_bin[LANE_NIR])) + START_SUM_W'(regs_start_shift);
    nir_origin_sum = ORIGIN_W'(pulse_bin[LANE_NIR]) + ORIGIN_W'(regs_start_origin_shift);
    if (nir_sum < 0) begin
      nir_start  = '0;
      nir_origin = ORIGIN_W'(regs_start_lead);
    end else if (nir_sum > SUM_LAST) begin
      nir_start  = GATE_BIN_W'(SUM_LAST);
      nir_origin = ORIGIN_W'(SUM_LAST) + ORIGIN_W'(regs_start_lead);
    end else begin
      nir_start  = GATE_BIN_W'(nir_sum);
      nir_origin = nir_origin_sum;
    end
  end

  assign rise_mode = regs_start_phase && regs_start_lead != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      green_seen_q <= 1'b0;
      green_wait_q <= 1'b0;
      found_q      <= 1'b0;
    end else if (line_start_gate) begin
      green_seen_q <= 1'b0;
      green_wait_q <= 1'b0;
      found_q      <= 1'b0;
    end else begin
      green_seen_q <= green_seen;
      green_wait_q <= green_wait_q || (green_seen && green_wait);
      found_q      <= found_q || take_nir || take_green;
    end
  end

  always_ff @(posedge clk) begin
    if (pulse[LANE_GREEN]) begin
      green_bin_q      <= pulse_bin[LANE_GREEN];
      green_decision_q <= pulse_decision[LANE_GREEN];
    end
  end

  always_ff @(posedge clk) begin
    if (!found_q && take_nir) begin
      lane_q <= LANE_IDX_W'(LANE_NIR);
      bin_q  <= nir_start;
    end else if (!found_q && take_green) begin
      lane_q <= LANE_IDX_W'(LANE_GREEN);
      bin_q  <= green_start;
    end
  end

  // First candidate bin, one cycle after the start bin
  always_ff @(posedge clk) begin
    if (found_q) begin
      region_q <= REGION_W'(bin_q) + REGION_W'(regs_start_blank) + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Start phase, stage 1: fit samples
  // --------------------------------------------------------------------------

  // The surface fit is repeated for both lanes at their pulses, from the
  // samples in the line, because the surface unit fits only after the gate.
  // The phase of the lane that becomes the start lane is used.
  function automatic logic signed [FILT_W-1:0] line_sample(
      input fit_sample_t sample, input logic [GATE_CYCLE_W-1:0] cycle, input int unsigned lane,
      input logic [TAIL_BIN_W-1:0] bin);
    logic [AGE_W-1:0] age;
    logic signed [FILT_W-1:0] value;
    age   = AGE_W'(cycle) - AGE_W'(bin[TAIL_BIN_W-1:SLOT_W]);
    value = '0;
    if (lane == LANE_GREEN) begin
      for (int tap = 0; tap <= RISE_AGES; tap++) begin
        if (age == AGE_W'(tap)) begin
          value = signed'(sample.green[tap][bin[SLOT_W-1:0]]);
        end
      end
    end else begin
      for (int tap = 0; tap <= FIT_AGES; tap++) begin
        if (age == AGE_W'(tap)) begin
          value = signed'(sample.nir[tap][bin[SLOT_W-1:0]]);
        end
      end
    end
    return value;
  endfunction

  // Phase origin s + k, max(k, m) for a green start
  assign lane_origin[LANE_GREEN] = (pulse_bin[LANE_GREEN] < GATE_BIN_W'(regs_start_lead))
                                   ? ORIGIN_W'(regs_start_lead) : ORIGIN_W'(pulse_bin[LANE_GREEN]);
  assign lane_origin[LANE_NIR] = nir_origin;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [TAIL_BIN_W-1:0] bin;
      logic [TAIL_BIN_W-1:0] tail_bin;
      bin = TAIL_BIN_W'(pulse_bin[lane]);
      tail_bin = bin + TAIL_BIN_W'(regs_start_tail_distance);
      fit_samples_next[lane].inner = pulse_bin[lane] != '0
                                     && pulse_bin[lane] != GATE_BIN_W'(GATE_SAMPLES - 1);
      fit_samples_next[lane].left =
          line_sample(line_start_sample, line_start_cycle, lane, bin - 1'b1);
      fit_samples_next[lane].peak = line_sample(line_start_sample, line_start_cycle, lane, bin);
      fit_samples_next[lane].right =
          line_sample(line_start_sample, line_start_cycle, lane, bin + 1'b1);
      fit_samples_next[lane].tail = '0;
      if (lane == LANE_GREEN && tail_bin <= TAIL_BIN_LAST) begin
        fit_samples_next[lane].tail =
            line_sample(line_start_sample, line_start_cycle, lane, tail_bin);
      end
      fit_samples_next[lane].bin    = pulse_bin[lane];
      fit_samples_next[lane].origin = lane_origin[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_valid_s1 <= '0;
      fit_valid_s2 <= '0;
      fit_valid_s3 <= '0;
    end else begin
      fit_valid_s1 <= pulse;
      fit_valid_s2 <= fit_valid_s1;
      fit_valid_s3 <= fit_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (pulse[lane]) begin
        fit_samples_s1[lane] <= fit_samples_next[lane];
      end
    end
  end

  // Green rising edge
  always_comb begin
    logic [TAIL_BIN_W-1:0] bin;
    bin = TAIL_BIN_W'(pulse_bin[LANE_GREEN]);
    for (int distance = 2; distance <= RISE_SPAN; distance++) begin
      rise_samples_next.level[distance] =
          line_sample(line_start_sample, line_start_cycle, LANE_GREEN, bin - TAIL_BIN_W'(distance));
    end
    for (int distance = 1; distance <= RISE_SPAN; distance++) begin
      rise_samples_next.in_gate[distance] = pulse_bin[LANE_GREEN] >= GATE_BIN_W'(distance);
    end
  end

  always_ff @(posedge clk) begin
    if (pulse[LANE_GREEN] && rise_mode) begin
      rise_samples_s1 <= rise_samples_next;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: tail products, parabola terms, position base
  // --------------------------------------------------------------------------

  // The tail weight multiplies the signed high half and the unsigned low
  // half of the tail sample apart, so each product is half as wide.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      fit_terms_next[lane].inner = fit_samples_s1[lane].inner;
      fit_terms_next[lane].tail_high = TAIL_HIGH_W'(signed'({1'b0, regs_start_tail_weight}))
          * TAIL_HIGH_W'(signed'(fit_samples_s1[lane].tail[FILT_W-1:TAIL_SPLIT_W]));
      fit_terms_next[lane].tail_low = TAIL_LOW_W'(regs_start_tail_weight)
          * TAIL_LOW_W'(fit_samples_s1[lane].tail[TAIL_SPLIT_W-1:0]);
      fit_terms_next[lane].difference = SURF_NUM_W'(fit_samples_s1[lane].right)
                                        - SURF_NUM_W'(fit_samples_s1[lane].left);
      fit_terms_next[lane].den_half = (SURF_DIVISOR_W'(fit_samples_s1[lane].peak) <<< 1)
                                      - SURF_DIVISOR_W'(fit_samples_s1[lane].left)
                                      - SURF_DIVISOR_W'(fit_samples_s1[lane].right);
      fit_terms_next[lane].base = signed'(PHASE_SUM_W'({fit_samples_s1[lane].bin, FRAC_W'(0)}))
                                  + PHASE_SUM_W'(signed'(regs_start_offset[lane]));
      fit_terms_next[lane].origin = signed'(PHASE_SUM_W'({fit_samples_s1[lane].origin, FRAC_W'(0)}))
                                    + PHASE_SUM_W'(signed'(regs_start_offset[LANE_GREEN]));
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (fit_valid_s1[lane]) begin
        fit_terms_s2[lane] <= fit_terms_next[lane];
      end
    end
  end

  // The crossing is the nearest of bins m - 1 to m - 6 in the gate with
  // y <= h, picked one-hot, and the edge bin e lies one bin after it
  always_comb begin
    logic        [RISE_SPAN:0][FILT_W-1:0] level;
    logic        [RISE_SPAN:1]             below;
    logic        [RISE_SPAN:1]             pick;
    logic                                  nearer;
    logic signed [ FILT_W-1:0]             threshold;
    level[0] = fit_samples_s1[LANE_GREEN].peak;
    level[1] = fit_samples_s1[LANE_GREEN].left;
    for (int distance = 2; distance <= RISE_SPAN; distance++) begin
      level[distance] = rise_samples_s1.level[distance];
    end
    threshold = fit_samples_s1[LANE_GREEN].peak >>> RISE_SHIFT;

    nearer = 1'b0;
    for (int distance = 1; distance <= RISE_SPAN; distance++) begin
      below[distance] = rise_samples_s1.in_gate[distance] && signed'(level[distance]) <= threshold;
      pick[distance]  = below[distance] && !nearer;
      nearer          = nearer || below[distance];
    end

    rise_pick_next = '0;
    rise_pick_next.found = nearer;
    rise_pick_next.level = threshold;
    rise_pick_next.reach = RISE_BIN_W'(fit_samples_s1[LANE_GREEN].bin) + RISE_BIN_W'(RISE_REACH)
                           - RISE_BIN_W'(regs_start_lead);
    for (int distance = 1; distance <= RISE_SPAN; distance++) begin
      rise_pick_next.gap  = rise_pick_next.gap | ({RISE_GAP_W{pick[distance]}}
                                                  & RISE_GAP_W'(distance - 1));
      rise_pick_next.high = rise_pick_next.high | ({FILT_W{pick[distance]}} & level[distance-1]);
      rise_pick_next.low = rise_pick_next.low | ({FILT_W{pick[distance]}} & level[distance]);
    end
  end

  always_ff @(posedge clk) begin
    if (fit_valid_s1[LANE_GREEN] && rise_mode) begin
      rise_pick_s2 <= rise_pick_next;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: divider operands and phase offsets
  // --------------------------------------------------------------------------

  // The numerator and its negation are formed side by side, so the stage
  // holds one add of three terms. floor(u t / 256) is exactly 16 times the
  // high product plus floor(low product / 256), because the high half's
  // place, 4096, is a multiple of 256. A lane without a fit divides 0 by 0
  // and drops the quotient.
  always_comb begin
    logic        [   RISE_BIN_W-1:0] rise_sum;
    logic        [   RISE_BIN_W-1:0] rise_sum_less;
    logic                            rise_held;
    logic                            rise_held_less;
    logic                            rise_borrow;
    logic signed [  RISE_TEST_W-1:0] rise_test;
    logic        [RISE_EXCESS_W-1:0] rise_excess;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic signed [SURF_NUM_W-1:0] tail_high;
      logic signed [SURF_NUM_W-1:0] tail_low;
      logic signed [SURF_NUM_W-1:0] num;
      logic signed [SURF_NUM_W-1:0] num_negated;
      tail_high = SURF_NUM_W'(fit_terms_s2[lane].tail_high) <<< (TAIL_SPLIT_W - TAIL_WEIGHT_W);
      tail_low = signed'(SURF_NUM_W'(fit_terms_s2[lane].tail_low >> TAIL_WEIGHT_W));
      num = fit_terms_s2[lane].difference - tail_high - tail_low;
      num_negated = tail_high + tail_low - fit_terms_s2[lane].difference;
      fit_operands_next[lane].use_fit = fit_terms_s2[lane].inner && fit_terms_s2[lane].den_half > 0;
      fit_operands_next[lane].rise = 1'b0;
      fit_operands_next[lane].negative = num < 0;
      fit_operands_next[lane].dividend = '0;
      fit_operands_next[lane].divisor = '0;
      if (fit_operands_next[lane].use_fit) begin
        fit_operands_next[lane].dividend = {
          (FILT_W + 1)'(fit_operands_next[lane].negative ? num_negated : num), FRAC_W'(0)
        };
        fit_operands_next[lane].divisor = {fit_terms_s2[lane].den_half[SURF_DIVISOR_W-2:0], 1'b0};
      end
      fit_operands_next[lane].base = fit_terms_s2[lane].base;
      fit_operands_next[lane].phase_base = fit_terms_s2[lane].base - fit_terms_s2[lane].origin;
      fit_operands_next[lane].phase_low = -fit_terms_s2[lane].origin;
      fit_operands_next[lane].phase_high = POS_HIGH - fit_terms_s2[lane].origin;
    end

    // Edge reference 256 (e + 4) + 185 - phi. Its whole bins lose one when
    // phi > 185, that is when 256 (y(e) - h) >= 186 (y(e) - y(e - 1)), which
    // is tested here because the start bin is needed before the quotient.
    // Both differences are positive, because y(m) > 0 from the surface
    // search. The phase base is 185, or 441 after a borrow, and takes the
    // whole bins past the gate's last bin when s is held there.
    rise_test = RISE_TEST_W'(rise_pick_s2.high) * RISE_HIGH_WEIGHT
                + RISE_TEST_W'(rise_pick_s2.low) * RISE_LOW_WEIGHT
                - (RISE_TEST_W'(rise_pick_s2.level) <<< FRAC_W);
    rise_borrow = rise_test >= 0;
    rise_sum = rise_pick_s2.reach - RISE_BIN_W'(rise_pick_s2.gap);
    rise_sum_less = rise_pick_s2.reach - RISE_BIN_W'(rise_pick_s2.gap) - 1'b1;
    rise_held = rise_sum > RISE_BIN_LAST;
    rise_held_less = rise_sum_less > RISE_BIN_LAST;
    rise_excess = RISE_EXCESS_W'(rise_sum - RISE_BIN_LAST);
    rise_start_next.found = rise_mode && rise_pick_s2.found;
    if (rise_borrow ? rise_held_less : rise_held) begin
      rise_start_next.bin = GATE_BIN_W'(GATE_SAMPLES - 1);
    end else begin
      rise_start_next.bin = rise_borrow ? GATE_BIN_W'(rise_sum_less) : GATE_BIN_W'(rise_sum);
    end
    if (rise_start_next.found) begin
      fit_operands_next[LANE_GREEN].use_fit = 1'b1;
      fit_operands_next[LANE_GREEN].rise = 1'b1;
      fit_operands_next[LANE_GREEN].negative = 1'b1;
      fit_operands_next[LANE_GREEN].dividend = {
        (FILT_W + 1)'((FILT_W + 1)'(rise_pick_s2.high) - (FILT_W + 1)'(rise_pick_s2.level)),
        FRAC_W'(0)
      };
      fit_operands_next[LANE_GREEN].divisor = SURF_DIVISOR_W'(rise_pick_s2.high)
                                              - SURF_DIVISOR_W'(rise_pick_s2.low);
      fit_operands_next[LANE_GREEN].phase_base = rise_borrow ? RISE_BORROW_BASE : RISE_BASE;
      if (rise_borrow ? rise_held_less : rise_held) begin
        fit_operands_next[LANE_GREEN].phase_base = PHASE_SUM_W'({rise_excess, FRAC_W'(0)})
                                                   + RISE_BASE;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (fit_valid_s2[lane]) begin
        fit_operands_s3[lane] <= fit_operands_next[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fit_valid_s2[LANE_GREEN]) begin
      rise_start_s3 <= rise_start_next;
    end
  end

  // The green start bin is ready once the green operands are
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_ready_q <= 1'b0;
    end else if (line_start_gate) begin
      rise_ready_q <= 1'b0;
    end else if (fit_valid_s2[LANE_GREEN]) begin
      rise_ready_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Divider, one per lane
  // --------------------------------------------------------------------------

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_div
    // The divider carries no tag here
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_tag;
    /* verilator lint_on UNUSEDSIGNAL */

    slr_div #(
        .DIVIDEND_W(SURF_DIVIDEND_W),
        .DIVISOR_W (SURF_DIVISOR_W),
        .QUOTIENT_W(FRAC_W),
        .TAG_W     (1)
    ) u_div (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (fit_valid_s3[lane]),
        .in_dividend (fit_operands_s3[lane].dividend),
        .in_divisor  (fit_operands_s3[lane].divisor),
        .in_tag      (1'b0),
        .out_valid   (div_out_valid[lane]),
        .out_quotient(div_out_quotient[lane]),
        .out_tag     (unused_tag)
    );
  end

  // --------------------------------------------------------------------------
  // Phase
  // --------------------------------------------------------------------------

  // p = clamp(pos - 256 (s + k) - LANE_OFFSET_green, -255, 255), where pos is the
  // lane's position clamped to its range. The sums and their range tests take
  // one stage and the choice and clamp the next, so each stage holds one adder.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic        [     FRAC_W-1:0] magnitude;
      logic signed [PHASE_SUM_W-1:0] pos_sum;
      logic signed [PHASE_SUM_W-1:0] phase_sum;
      magnitude = div_out_quotient[lane];
      if (lane != LANE_GREEN && magnitude > FRAC_W'(FRAC_LIMIT)) begin
        magnitude = FRAC_W'(FRAC_LIMIT);
      end
      if (!fit_operands_s3[lane].use_fit) begin
        magnitude = '0;
      end

      if (fit_operands_s3[lane].negative) begin
        pos_sum   = fit_operands_s3[lane].base - PHASE_SUM_W'(magnitude);
        phase_sum = fit_operands_s3[lane].phase_base - PHASE_SUM_W'(magnitude);
      end else begin
        pos_sum   = fit_operands_s3[lane].base + PHASE_SUM_W'(magnitude);
        phase_sum = fit_operands_s3[lane].phase_base + PHASE_SUM_W'(magnitude);
      end
      phase_sums_next[lane].phase      = phase_sum;
      phase_sums_next[lane].phase_low  = fit_operands_s3[lane].phase_low;
      phase_sums_next[lane].phase_high = fit_operands_s3[lane].phase_high;
      phase_sums_next[lane].pos_low    = !fit_operands_s3[lane].rise && pos_sum < 0;
      phase_sums_next[lane].pos_high   = !fit_operands_s3[lane].rise && pos_sum > POS_HIGH;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_s1 <= '0;
    end else begin
      sum_valid_s1 <= div_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (div_out_valid[lane]) begin
        phase_sums_s1[lane] <= phase_sums_next[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic signed [PHASE_SUM_W-1:0] phase_sum;
      phase_sum = phase_sums_s1[lane].phase;
      if (phase_sums_s1[lane].pos_low) begin
        phase_sum = phase_sums_s1[lane].phase_low;
      end else if (phase_sums_s1[lane].pos_high) begin
        phase_sum = phase_sums_s1[lane].phase_high;
      end
      if (phase_sum > PHASE_HIGH) begin
        phase_sum = PHASE_HIGH;
      end else if (phase_sum < PHASE_LOW) begin
        phase_sum = PHASE_LOW;
      end
      phase_next[lane].negative  = phase_sum < 0;
      phase_next[lane].magnitude = FRAC_W'((phase_sum < 0) ? -phase_sum : phase_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_ready_q <= '0;
    end else if (line_start_gate) begin
      phase_ready_q <= '0;
    end else begin
      phase_ready_q <= phase_ready_q | sum_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (sum_valid_s1[lane]) begin
        phase_q[lane] <= phase_next[lane];
      end
    end
  end

  // The start lane's phase has a register of its own that follows
  // phase_q[lane_q] in every cycle, so the decay move multiplies from a flop
  // and not through the lane select.
  always_ff @(posedge clk) begin
    if (!found_q && take_nir) begin
      start_phase_q <= sum_valid_s1[LANE_NIR] ? phase_next[LANE_NIR] : phase_q[LANE_NIR];
    end else if (!found_q && take_green) begin
      start_phase_q <= sum_valid_s1[LANE_GREEN] ? phase_next[LANE_GREEN] : phase_q[LANE_GREEN];
    end else if (sum_valid_s1[lane_q]) begin
      start_phase_q <= phase_next[lane_q];
    end
  end

  assign start_found       = found_q;
  assign start_lane        = lane_q;
  assign start_bin         = bin_q;
  assign start_region      = region_q;
  assign start_phase_ready = found_q && phase_ready_q[lane_q];
  assign start_phase       = start_phase_q;

endmodule
