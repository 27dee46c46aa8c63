// ============================================================================
// tb_accum.sv : accumulator unit testbench
// ============================================================================

module tb_accum;

  import slr_pkg::*;
  import slr_accum_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam longint CYCLE_LIMIT = 40_000_000;
  localparam int SAMPLE_HIGH = 4095;
  localparam int SAMPLE_LOW = -4096;
  localparam int SUM_HIGH = 2 ** (SUM_W - 1) - 1;
  localparam int SUM_LOW = -(2 ** (SUM_W - 1));
  localparam int NOISE_HIGH = 2 ** NOISE_W - 1;
  localparam int FRAC_HIGH = 2 ** FRAC_W - 1;
  localparam int SHOT_CHOICES = 5;
  localparam int SHOT_CHOICE[SHOT_CHOICES] = '{1, 2, 3, 64, MAX_SHOTS};
  localparam int DRAIN_CYCLES = 2 * RESULT_LATENCY + 4;

  typedef enum int {
    FILL_RANDOM,
    FILL_HIGH,
    FILL_LOW,
    FILL_SMALL,
    FILL_RAMP
  } fill_e;

  typedef logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][SUM_W-1:0] beat_sums_t;

  typedef enum int {
    GAP_MIN,
    GAP_SHORT,
    GAP_SPACING
  } gap_e;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
  logic        capture_accum_valid;
  cap_beat_t   capture_accum_beat;
  shot_desc_t  capture_accum_desc;
  logic        accum_gain_valid;
  acc_beat_t   accum_gain_beat;
  acc_desc_t   accum_gain_desc;
  logic        accum_regs_valid;
  acc_result_t accum_regs_result;
  longint      cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  slr_accum u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .capture_accum_valid(capture_accum_valid),
      .capture_accum_beat (capture_accum_beat),
      .capture_accum_desc (capture_accum_desc),
      .accum_gain_valid   (accum_gain_valid),
      .accum_gain_beat    (accum_gain_beat),
      .accum_gain_desc    (accum_gain_desc),
      .accum_regs_valid   (accum_regs_valid),
      .accum_regs_result  (accum_regs_result)
  );

  // --------------------------------------------------------------------------
  // Reference model of the accumulation
  // --------------------------------------------------------------------------

  // Samples and clip marks of the shot being driven, by channel and bin
  int          shot_sample     [ CHANNELS] [GATE_SAMPLES];
  bit          shot_clip       [ CHANNELS] [GATE_SAMPLES];
  shot_desc_t  shot_desc;

  // Sequence state: sums, clip marks and the per-sequence totals
  int          model_sum       [ CHANNELS] [GATE_SAMPLES];
  bit          model_clip      [ CHANNELS] [GATE_SAMPLES];
  int          model_count;
  longint      model_noise     [ CHANNELS];
  int          model_frac;
  bit          model_saturated;

  acc_beat_t   expect_beat     [        $];
  acc_desc_t   expect_desc     [        $];
  acc_result_t expect_result   [        $];
  longint      input_cycle     [        $];
  longint      last_cycle      [        $];

  int          errors;
  int          checks;
  int          shots_driven;
  int          records_summed;
  int          records_single;
  int          resets_in_gate;
  int          deferred_by_k   [MAX_SHOTS];
  int          deferred_last;
  int          cut_sequences;
  int          min_gaps;
  int          full_scale_sums;

  function automatic int clamp_sum(int value, ref bit saturated);
    if (value > SUM_HIGH) begin
      saturated = 1'b1;
      return SUM_HIGH;
    end
    if (value < SUM_LOW) begin
      saturated = 1'b1;
      return SUM_LOW;
    end
    return value;
  endfunction

  // Expected output of the shot in shot_sample, shot_clip and shot_desc
  task automatic model_shot();
    int          shots;
    int          k;
    bit          contributes;
    bit          summed;
    bit          final_shot;
    acc_beat_t   beat;
    acc_desc_t   desc;
    acc_result_t result;
    int          stream_sum  [CHANNELS][GATE_SAMPLES];
    bit          stream_clip [CHANNELS][GATE_SAMPLES];

    shots       = int'(shot_desc.info.shots);
    k           = int'(shot_desc.info.k);
    contributes = !shot_desc.info.deferred;
    final_shot  = (k == shots - 1);
    summed      = (shots > 1) && final_shot;

    // Own samples by default
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int bin = 0; bin < GATE_SAMPLES; bin++) begin
        stream_sum[ch][bin]  = shot_sample[ch][bin];
        stream_clip[ch][bin] = shot_clip[ch][bin];
      end
    end

    if (shots > 1) begin
      if (k == 0) begin
        model_count     = 0;
        model_frac      = 0;
        model_saturated = 1'b0;
        for (int ch = 0; ch < CHANNELS; ch++) begin
          model_noise[ch] = 0;
          for (int bin = 0; bin < GATE_SAMPLES; bin++) begin
            model_sum[ch][bin]  = 0;
            model_clip[ch][bin] = 1'b0;
          end
        end
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int bin = 0; bin < GATE_SAMPLES; bin++) begin
          int value;
          bit clip;
          value = model_sum[ch][bin] + (contributes ? shot_sample[ch][bin] : 0);
          value = clamp_sum(value, model_saturated);
          clip  = model_clip[ch][bin] || (contributes && shot_clip[ch][bin]);
          if (summed) begin
            stream_sum[ch][bin]  = value;
            stream_clip[ch][bin] = clip;
          end else begin
            model_sum[ch][bin]  = value;
            model_clip[ch][bin] = clip;
          end
        end
      end
      if (contributes) begin
        model_count++;
        model_frac += int'(shot_desc.info.t0_frac);
        for (int ch = 0; ch < CHANNELS; ch++) begin
          model_noise[ch] += longint'(shot_desc.noise[ch]);
        end
      end
    end

    // Beats
    for (int b = 0; b < GATE_BEATS; b++) begin
      beat_sums_t sums;
      beat       = '0;
      beat.first = (b == 0);
      beat.last  = (b == GATE_BEATS - 1);
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int s = 0; s < BEAT_SAMPLES; s++) begin
          sums[ch][s]      = SUM_W'(stream_sum[ch][b*BEAT_SAMPLES+s]);
          beat.clip[ch][s] = stream_clip[ch][b*BEAT_SAMPLES+s];
        end
      end
      beat.sum = sums;
      expect_beat.push_back(beat);
    end

    // Descriptor and record result
    result.final_shot = final_shot;
    result.sum_record = summed;
    if (summed) begin
      desc.count = COUNT_W'(model_count);
      for (int ch = 0; ch < CHANNELS; ch++) begin
        desc.noise_sum[ch] = NOISE_SUM_W'(model_noise[ch]);
      end
      result.count     = COUNT_W'(model_count);
      result.saturated = model_saturated;
      result.t0_frac   = (model_count == 0) ? '0 : FRAC_W'(model_frac / model_count);
      result.delay     = shot_desc.info.bound_delay;
      records_summed++;
    end else begin
      desc.count = COUNT_W'(1);
      for (int ch = 0; ch < CHANNELS; ch++) begin
        desc.noise_sum[ch] = NOISE_SUM_W'(shot_desc.noise[ch]);
      end
      result.count     = COUNT_W'(1);
      result.saturated = 1'b0;
      result.t0_frac   = shot_desc.info.t0_frac;
      result.delay     = shot_desc.info.delay;
      records_single++;
    end
    expect_desc.push_back(desc);
    expect_result.push_back(result);
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int fill_value(fill_e fill, int ch, int bin);
    case (fill)
      FILL_HIGH:  return SAMPLE_HIGH;
      FILL_LOW:   return SAMPLE_LOW;
      FILL_SMALL: return random_range(-8, 8);
      FILL_RAMP:  return ((bin + 97 * ch) % 8191) - 4095;
      default:    return random_range(SAMPLE_LOW, SAMPLE_HIGH);
    endcase
  endfunction

  // Fills the shot arrays and descriptor. Clip marks are set with the given
  // chance in percent.
  task automatic make_shot(int shots, int k, bit deferred, fill_e fill, int clip_percent,
                           int bound_delay, bit noise_high);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int bin = 0; bin < GATE_SAMPLES; bin++) begin
        shot_sample[ch][bin] = fill_value(fill, ch, bin);
        shot_clip[ch][bin]   = (random_range(0, 99) < clip_percent);
      end
    end
    shot_desc                  = '0;
    shot_desc.info.seq         = $urandom;
    shot_desc.info.tod         = {$urandom, $urandom};
    shot_desc.info.k           = K_W'(k);
    shot_desc.info.shots       = COUNT_W'(shots);
    shot_desc.info.gen         = GEN_W'($urandom);
    shot_desc.info.t0_frac     = noise_high ? FRAC_W'(FRAC_HIGH) : FRAC_W'($urandom);
    shot_desc.info.bound_delay = DELAY_W'(bound_delay);
    shot_desc.info.delay       = DELAY_W'(bound_delay);
    shot_desc.info.deferred    = deferred;
    shot_desc.info.t0_missing  = 1'($urandom);
    if (deferred) begin
      int placed;
      placed = bound_delay + 4 * random_range(1, 300);
      shot_desc.info.delay = (placed > 65535) ? '1 : DELAY_W'(placed);
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      shot_desc.noise[ch] = noise_high ? NOISE_W'(NOISE_HIGH) : NOISE_W'($urandom);
    end
  endtask

  function automatic shot_desc_t junk_desc();
    shot_desc_t desc;
    desc.info.seq            = $urandom;
    desc.info.tod            = {$urandom, $urandom};
    desc.info.k              = K_W'($urandom);
    desc.info.shots          = COUNT_W'($urandom);
    desc.info.gen            = GEN_W'($urandom);
    desc.info.t0_frac        = FRAC_W'($urandom);
    desc.info.delay          = DELAY_W'($urandom);
    desc.info.bound_delay    = DELAY_W'($urandom);
    desc.info.t0_missing     = 1'($urandom);
    desc.info.deferred       = 1'($urandom);
    desc.info.trig_skew      = 1'($urandom);
    desc.info.sample_invalid = 1'($urandom);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      desc.noise[ch] = NOISE_W'($urandom);
    end
    return desc;
  endfunction

  function automatic cap_beat_t junk_beat();
    cap_beat_t beat;
    beat.first = 1'($urandom);
    beat.last  = 1'($urandom);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int s = 0; s < BEAT_SAMPLES; s++) begin
        beat.sample[ch][s] = GATE_W'($urandom);
        beat.clip[ch][s]   = 1'($urandom);
      end
    end
    return beat;
  endfunction

  task automatic drive_idle();
    capture_accum_valid = 1'b0;
    capture_accum_beat  = junk_beat();
    capture_accum_desc  = junk_desc();
  endtask

  function automatic int pick_gap(gap_e gap);
    case (gap)
      GAP_MIN:   return GATE_GAP_MIN;
      GAP_SHORT: return random_range(GATE_GAP_MIN, 3 * GATE_GAP_MIN);
      default:   return random_range(GATE_SPACING, GATE_SPACING + 40);
    endcase
  endfunction

  // Resets the unit asynchronously in the middle of a cycle and releases it
  // away from the clock edge. What was due from the unit is dropped.
  task automatic pulse_reset(int cycles);
    #3;
    rst_n = 1'b0;
    drive_idle();
    expect_beat.delete();
    expect_desc.delete();
    expect_result.delete();
    input_cycle.delete();
    last_cycle.delete();
    repeat (cycles) @(posedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // Drives the shot of make_shot, then idles for the gap. A reset_beat of
  // -1 lets the gate run to its end.
  task automatic drive_shot(int gap, int reset_beat = -1);
    model_shot();
    if (gap == GATE_GAP_MIN) begin
      min_gaps++;
    end
    for (int b = 0; b < GATE_BEATS; b++) begin
      @(posedge clk);
      #1;
      if (b == reset_beat) begin
        resets_in_gate++;
        pulse_reset(random_range(1, 6));
        repeat (GATE_GAP_MIN) @(posedge clk);
        return;
      end
      capture_accum_valid      = 1'b1;
      capture_accum_beat.first = (b == 0);
      capture_accum_beat.last  = (b == GATE_BEATS - 1);
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int s = 0; s < BEAT_SAMPLES; s++) begin
          capture_accum_beat.sample[ch][s] = GATE_W'(shot_sample[ch][b*BEAT_SAMPLES+s]);
          capture_accum_beat.clip[ch][s]   = shot_clip[ch][b*BEAT_SAMPLES+s];
        end
      end
      capture_accum_desc = (b == 0) ? shot_desc : junk_desc();
    end
    shots_driven++;
    if (shot_desc.info.deferred) begin
      deferred_by_k[int'(shot_desc.info.k)]++;
      if (int'(shot_desc.info.k) == int'(shot_desc.info.shots) - 1) begin
        deferred_last++;
      end
    end
    @(posedge clk);
    #1;
    drive_idle();
    repeat (gap - 1) @(posedge clk);
  endtask

  // One sequence of N shots, cut after `length` shots. defer_mask marks
  // deferred shots by k; defer_percent adds random ones.
  task automatic run_sequence(int shots, int length, bit [63:0] defer_mask, int defer_percent,
                              fill_e fill, int clip_percent, gap_e gap, bit noise_high = 1'b0);
    int bound_delay;
    bound_delay = random_range(0, 65535);
    if (length < shots) begin
      cut_sequences++;
    end
    for (int k = 0; k < length; k++) begin
      bit deferred;
      deferred = defer_mask[k] || (random_range(0, 99) < defer_percent);
      make_shot(shots, k, deferred, fill, clip_percent, bound_delay, noise_high);
      drive_shot(pick_gap(gap));
    end
  endtask

  function automatic int random_shots();
    int shots;
    shots = SHOT_CHOICE[$urandom_range(0, SHOT_CHOICES-1)];
    return (shots > MAX_SHOTS) ? MAX_SHOTS : shots;
  endfunction

  // --------------------------------------------------------------------------
  // Output checks
  // --------------------------------------------------------------------------

  // Outputs are sampled on the falling edge, where they are stable
  always @(negedge clk) begin
    if (rst_n) begin
      if (capture_accum_valid) begin
        input_cycle.push_back(cycle);
        if (capture_accum_beat.last) begin
          last_cycle.push_back(cycle);
        end
      end

      if (accum_gain_valid) begin
        check_beat();
      end

      if (accum_regs_valid) begin
        check_result();
      end
    end
  end

  task automatic check_beat();
    acc_beat_t  expected;
    longint     sent;
    beat_sums_t got_sums;
    beat_sums_t expected_sums;
    if (expect_beat.size() == 0 || input_cycle.size() == 0) begin
      errors++;
      $error("tb_accum: output beat with none expected, cycle %0d", cycle);
      return;
    end
    expected = expect_beat.pop_front();
    sent     = input_cycle.pop_front();
    checks++;
    if (cycle - sent != longint'(ACCUM_LATENCY)) begin
      errors++;
      $error("tb_accum: output beat %0d cycles after its input beat, not %0d", cycle - sent,
             ACCUM_LATENCY);
    end
    if (accum_gain_beat.first != expected.first || accum_gain_beat.last != expected.last) begin
      errors++;
      $error("tb_accum: first/last %b%b, expected %b%b, cycle %0d", accum_gain_beat.first,
             accum_gain_beat.last, expected.first, expected.last, cycle);
    end
    got_sums      = accum_gain_beat.sum;
    expected_sums = expected.sum;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int s = 0; s < BEAT_SAMPLES; s++) begin
        if (got_sums[ch][s] != expected_sums[ch][s]) begin
          errors++;
          $error("tb_accum: channel %0d sample %0d sum %0d, expected %0d, cycle %0d", ch, s,
                 $signed(got_sums[ch][s]), $signed(expected_sums[ch][s]), cycle);
        end
        if (accum_gain_beat.clip[ch][s] != expected.clip[ch][s]) begin
          errors++;
          $error("tb_accum: channel %0d sample %0d clip %b, expected %b, cycle %0d", ch, s,
                 accum_gain_beat.clip[ch][s], expected.clip[ch][s], cycle);
        end
      end
    end
    if (expected_sums == {CHANNELS * BEAT_SAMPLES{SUM_W'(MAX_SHOTS * SAMPLE_HIGH)}}) begin
      full_scale_sums++;
    end
    if (accum_gain_beat.first) begin
      check_desc();
    end
  endtask

  task automatic check_desc();
    acc_desc_t expected;
    if (expect_desc.size() == 0) begin
      errors++;
      $error("tb_accum: descriptor with none expected, cycle %0d", cycle);
      return;
    end
    expected = expect_desc.pop_front();
    checks++;
    if (accum_gain_desc.count != expected.count) begin
      errors++;
      $error("tb_accum: count %0d, expected %0d, cycle %0d", accum_gain_desc.count, expected.count,
             cycle);
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (accum_gain_desc.noise_sum[ch] != expected.noise_sum[ch]) begin
        errors++;
        $error("tb_accum: channel %0d noise sum %0d, expected %0d, cycle %0d", ch,
               accum_gain_desc.noise_sum[ch], expected.noise_sum[ch], cycle);
      end
    end
  endtask

  task automatic check_result();
    acc_result_t expected;
    longint      sent;
    if (expect_result.size() == 0 || last_cycle.size() == 0) begin
      errors++;
      $error("tb_accum: record result with none expected, cycle %0d", cycle);
      return;
    end
    expected = expect_result.pop_front();
    sent     = last_cycle.pop_front();
    checks++;
    if (cycle - sent != longint'(RESULT_LATENCY)) begin
      errors++;
      $error("tb_accum: record result %0d cycles after the last beat, not %0d", cycle - sent,
             RESULT_LATENCY);
    end
    if (accum_regs_result !== expected) begin
      errors++;
      $error(
          "tb_accum: result final %b sum %b sat %b count %0d frac %0d delay %0d, expected final %b sum %b sat %b count %0d frac %0d delay %0d, cycle %0d",
          accum_regs_result.final_shot, accum_regs_result.sum_record, accum_regs_result.saturated,
          accum_regs_result.count, accum_regs_result.t0_frac, accum_regs_result.delay,
          expected.final_shot, expected.sum_record, expected.saturated, expected.count,
          expected.t0_frac, expected.delay, cycle);
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  task automatic directed_tests();
    int max_n;
    max_n = MAX_SHOTS;

    // Single shots, deferred and not, with clip marks
    for (int i = 0; i < 4; i++) begin
      run_sequence(1, 1, 64'(i % 2), 0, FILL_RANDOM, 10, GAP_MIN);
    end

    // Two and three shots, each k deferred once, then all deferred
    for (int shots = 2; shots <= 3; shots++) begin
      run_sequence(shots, shots, '0, 0, FILL_RANDOM, 5, GAP_SPACING);
      for (int k = 0; k < shots; k++) begin
        run_sequence(shots, shots, 64'(1) << k, 0, FILL_RAMP, 5, GAP_SHORT);
      end
      run_sequence(shots, shots, '1, 0, FILL_RANDOM, 5, GAP_MIN);
    end

    // Every k deferred once in a four-shot sequence
    if (max_n >= 4) begin
      for (int k = 0; k < 4; k++) begin
        run_sequence(4, 4, 64'(1) << k, 0, FILL_RANDOM, 3, GAP_MIN);
      end
    end

    // Full scale at the build maximum: largest sums, noise and fractions
    run_sequence(max_n, max_n, '0, 0, FILL_HIGH, 100, GAP_MIN, 1'b1);
    run_sequence(max_n, max_n, '0, 0, FILL_LOW, 0, GAP_MIN, 1'b1);

    // Build maximum with the first, a middle and the last shot deferred
    run_sequence(max_n, max_n, (64'(1) << (max_n - 1)) | (64'(1) << (max_n / 2)) | 64'(1), 0,
                 FILL_RANDOM, 2, GAP_SHORT);

    // Sequences cut short by an early k = 0, back to back
    run_sequence(3, 2, '0, 0, FILL_RANDOM, 5, GAP_MIN);
    run_sequence(max_n, 1, '0, 0, FILL_RANDOM, 5, GAP_MIN);
    run_sequence(max_n, max_n - 1, '0, 10, FILL_SMALL, 5, GAP_MIN);
    run_sequence(2, 2, '0, 0, FILL_RANDOM, 5, GAP_MIN);

    // Reset in the middle of a gate, then a new sequence
    make_shot(3, 0, 1'b0, FILL_RANDOM, 5, 100, 1'b0);
    drive_shot(GATE_GAP_MIN);
    make_shot(3, 1, 1'b0, FILL_RANDOM, 5, 100, 1'b0);
    drive_shot(GATE_GAP_MIN, GATE_BEATS / 2);
    run_sequence(3, 3, '0, 0, FILL_RANDOM, 5, GAP_MIN);
    make_shot(2, 0, 1'b0, FILL_RANDOM, 5, 100, 1'b0);
    drive_shot(GATE_GAP_MIN, 1);
    run_sequence(2, 2, '0, 0, FILL_RANDOM, 5, GAP_MIN);
    make_shot(1, 0, 1'b0, FILL_RANDOM, 5, 100, 1'b0);
    drive_shot(GATE_GAP_MIN, GATE_BEATS - 1);
    run_sequence(2, 2, '0, 0, FILL_RANDOM, 5, GAP_MIN);
  endtask

  task automatic random_tests(int sequences);
    for (int i = 0; i < sequences; i++) begin
      int    shots;
      int    length;
      int    reset_shot;
      fill_e fill;
      gap_e  gap;
      shots  = random_shots();
      length = (shots > 1 && random_range(0, 5) == 0) ? random_range(1, shots - 1) : shots;
      fill   = fill_e'(random_range(0, 4));
      gap    = gap_e'(random_range(0, 2));
      // One sequence in ten ends in a reset inside a gate
      reset_shot = (random_range(0, 9) == 0) ? random_range(0, length - 1) : -1;
      if (reset_shot < 0) begin
        run_sequence(shots, length, '0, 15, fill, random_range(0, 20), gap);
      end else begin
        for (int k = 0; k < length; k++) begin
          make_shot(shots, k, random_range(0, 5) == 0, fill, 5, 1000, 1'b0);
          if (k == reset_shot) begin
            drive_shot(pick_gap(gap), random_range(0, GATE_BEATS - 1));
            break;
          end
          drive_shot(pick_gap(gap));
        end
      end
    end
  endtask

  initial begin
    int sequences;
    int failures;

    errors          = 0;
    checks          = 0;
    shots_driven    = 0;
    records_summed  = 0;
    records_single  = 0;
    resets_in_gate  = 0;
    deferred_last   = 0;
    cut_sequences   = 0;
    min_gaps        = 0;
    full_scale_sums = 0;
    foreach (deferred_by_k[k]) deferred_by_k[k] = 0;

    if (!$value$plusargs("sequences=%d", sequences)) begin
      sequences = 40;
    end

    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (3) @(posedge clk);

    directed_tests();
    random_tests(sequences);
    repeat (DRAIN_CYCLES) @(posedge clk);

    // Everything expected has come out
    if (expect_beat.size() != 0 || expect_desc.size() != 0 || expect_result.size() != 0) begin
      errors++;
      $error("tb_accum: %0d beats, %0d descriptors and %0d results never came out",
             expect_beat.size(), expect_desc.size(), expect_result.size());
    end

    // Every case that the test claims to cover was driven
    for (int k = 0; k < 4 && k < MAX_SHOTS; k++) begin
      if (deferred_by_k[k] == 0) begin
        errors++;
        $error("tb_accum: no deferred shot with k = %0d", k);
      end
    end
    if (deferred_last == 0 || resets_in_gate < 3 || cut_sequences < 3 || min_gaps == 0
        || records_summed == 0 || full_scale_sums == 0) begin
      errors++;
      $error(
          "tb_accum: coverage short: %0d deferred last, %0d resets, %0d cut, %0d minimum gaps, %0d sums, %0d full-scale beats",
          deferred_last, resets_in_gate, cut_sequences, min_gaps, records_summed, full_scale_sums);
    end

    // Checker failures count as errors
    failures = int'(u_dut.u_slr_accum_chk.failures) + int'(u_dut.u_frac_div.u_slr_div_chk.failures);

    $display(
        "tb_accum: %0d shots, %0d summed and %0d single-shot records, %0d checks, %0d errors, %0d checker failures",
        shots_driven, records_summed, records_single, checks, errors, failures);
    if (errors == 0 && failures == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    wait (cycle >= CYCLE_LIMIT);
    $error("tb_accum: cycle limit of %0d reached", CYCLE_LIMIT);
    $display("TEST FAILED");
    $finish;
  end

endmodule
