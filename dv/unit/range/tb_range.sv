// ============================================================================
// tb_range.sv : range unit testbench
// ============================================================================

module tb_range;

  import slr_pkg::*;
  import tb_range_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam longint CYCLE_LIMIT     = 2_000_000;
  // Stated latencies: bottom result to range result, surface result to the
  // tracker pulse
  localparam longint DEPTH_LATENCY   = 29;
  localparam longint TRACK_AFTER     = 3;
  // Earliest bottom result after the end-of-gate pulse
  localparam int     BOTTOM_FIRST    = 40;
  // Last cycles after the end-of-gate pulse (E + 2) for E + 120 and E + 100
  localparam longint RESULT_LAST     = 118;
  localparam longint TRACK_LAST      = 98;
  localparam longint GATE_GAP_MIN    = 143;
  // Cycles from the end of a flush to the next gate end, for the drain
  localparam longint SETTLE_CYCLES   = 20;
  localparam real    ERROR_LIMIT_MM  = 2.0;
  localparam int     INDEX_133       = 5_578_424;
  localparam int     INDEX_136       = 5_704_253;
  // verilog_format: on

  typedef struct {
    logic [SEQ_W-1:0] seq;
    int               accum_at;
    int               surf_at;
    int               bottom_at;
    bit               final_shot;
    int               delay;
    bit               surf_found;
    bit               use_nir;
    int               pos;
    bit               bottom_found;
    int               water;
    int               reset_at;
  } gate_t;

  typedef struct {
    int     tag;
    int     sine;
    longint not_before;
  } nav_item_t;

  typedef struct {
    int tag;
    int sine;
  } beat_t;

  typedef struct {
    longint due;
    bit     stale;
    int     depth;
    int     horiz;
    bit     has_float;
    real    float_depth;
    real    float_horiz;
    int     water;
    int     sine;
    int     index;
  } result_expect_t;

  typedef struct {
    longint due;
    bit     hold;
    int     delay;
  } track_expect_t;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------

  logic                       clk;
  logic                       rst_n;
  proc_set_t                  regs_range_settings;
  logic                       regs_range_flush;
  logic                       s_nav_tvalid;
  logic                       s_nav_tready;
  logic           [NAV_W-1:0] s_nav_tdata;
  logic                       capture_range_gate_end;
  shot_info_t                 capture_range_shot;
  logic                       accum_range_valid;
  acc_result_t                accum_range_result;
  logic                       surf_range_valid;
  surf_result_t               surf_range_result;
  logic                       bottom_range_valid;
  bottom_result_t             bottom_range_result;
  logic                       range_regs_valid;
  range_result_t              range_regs_result;
  track_t                     range_capture_track;
  longint                     cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  slr_range u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_range_settings   (regs_range_settings),
      .regs_range_flush      (regs_range_flush),
      .s_nav_tvalid          (s_nav_tvalid),
      .s_nav_tready          (s_nav_tready),
      .s_nav_tdata           (s_nav_tdata),
      .capture_range_gate_end(capture_range_gate_end),
      .capture_range_shot    (capture_range_shot),
      .accum_range_valid     (accum_range_valid),
      .accum_range_result    (accum_range_result),
      .surf_range_valid      (surf_range_valid),
      .surf_range_result     (surf_range_result),
      .bottom_range_valid    (bottom_range_valid),
      .bottom_range_result   (bottom_range_result),
      .range_regs_valid      (range_regs_valid),
      .range_regs_result     (range_regs_result),
      .range_capture_track   (range_capture_track)
  );

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  int        errors = 0;
  int        checks = 0;
  int        gates_driven = 0;
  int        count_matched = 0;
  int        count_stale = 0;
  int        count_stale_later = 0;
  int        count_dropped = 0;
  int        count_flushed = 0;
  int        count_flush_drain = 0;
  int        count_full = 0;
  int        count_resets = 0;
  int        count_track_drop          [3];
  int        count_track_keep_miss = 0;
  int        count_clamp_low = 0;
  int        count_clamp_high = 0;
  int        count_step_limited = 0;
  int        count_non_final = 0;
  int        count_in_air = 0;
  int        count_reset_beat = 0;
  int        count_first_cycle = 0;
  int        count_long_match = 0;

  // Accuracy against float64
  real       worst_depth_error = 0.0;
  real       worst_horiz_error = 0.0;
  string     worst_depth_case = "";
  string     worst_horiz_case = "";
  int        vectors_checked = 0;

  // --------------------------------------------------------------------------
  // Nav source
  // --------------------------------------------------------------------------

  nav_item_t nav_queue                 [$];
  int        nav_idle_percent = 20;

  // The source keeps offering beats in reset, so that a beat can transfer
  // in the first cycle after it
  always @(posedge clk) begin
    if (s_nav_tvalid && s_nav_tready) begin
      void'(nav_queue.pop_front());
    end
    if (s_nav_tvalid && !s_nav_tready && rst_n) begin
      s_nav_tvalid <= 1'b1;
    end else if (nav_queue.size() > 0 && nav_queue[0].not_before <= cycle + 1 && $urandom_range(
            99, 0
        ) >= nav_idle_percent) begin
      s_nav_tvalid <= 1'b1;
      s_nav_tdata  <= {$urandom, nav_queue[0].sine[15:0], nav_queue[0].tag[15:0]};
    end else begin
      s_nav_tvalid <= 1'b0;
      s_nav_tdata  <= {$urandom, $urandom};
    end
  end

  // --------------------------------------------------------------------------
  // Model: tag FIFO, beam sine and tracker
  // --------------------------------------------------------------------------

  beat_t          model_fifo           [$];
  int             model_sine_latest;
  bit             model_held;
  int             model_value;
  int             model_misses;

  longint         gate_cycle = -1000;
  bit             flush_prev = 1'b0;
  int             flush_beats;
  int             flush_length;
  bit             gate_stale;
  int             gate_sine;
  int             gate_index;
  int             gate_target;
  int             gate_step;
  int             gate_hold;
  bit             record_final;
  int             record_delay;

  result_expect_t result_expect        [$];
  track_expect_t  track_expect         [$];

  // Float64 reference of the gate being driven, from the vector file
  bit             vector_active = 1'b0;
  real            vector_depth;
  real            vector_horiz;

  function automatic void model_reset();
    model_fifo.delete();
    model_sine_latest = 0;
    model_held = 1'b0;
    model_value = 0;
    model_misses = 0;
    record_final = 1'b0;
    result_expect.delete();
    track_expect.delete();
  endfunction

  function automatic void model_match(int shot_tag);
    int drops;
    drops = 0;
    while (model_fifo.size() > 0) begin
      int distance;
      distance = tag_distance(shot_tag, model_fifo[0].tag);
      if (distance == 0 || distance >= TAG_HALF) break;
      void'(model_fifo.pop_front());
      drops++;
      count_dropped++;
    end
    if (drops >= NAV_DEPTH - 1) count_long_match++;
    if (model_fifo.size() > 0 && model_fifo[0].tag == shot_tag) begin
      gate_sine = model_fifo[0].sine;
      model_sine_latest = gate_sine;
      gate_stale = 1'b0;
      void'(model_fifo.pop_front());
      count_matched++;
    end else begin
      if (model_fifo.size() > 0) begin
        count_stale_later++;
      end
      gate_sine  = model_sine_latest;
      gate_stale = 1'b1;
      count_stale++;
    end
  endfunction

  function automatic void model_track(surf_lane_t lane);
    longint error;
    longint delay;
    if (lane.found) begin
      error = floor_div(longint'(lane.pos) - longint'(gate_target), 256);
      if (error > gate_step || error < -gate_step) count_step_limited++;
      error = clamp(error, -gate_step, gate_step);
      delay = longint'(record_delay) + error;
      if (delay < 0) count_clamp_low++;
      if (delay > DELAY_LIMIT) count_clamp_high++;
      model_value  = int'(clamp(delay, 0, DELAY_LIMIT));
      model_held   = 1'b1;
      model_misses = 0;
    end else begin
      if (model_misses < MISS_LIMIT) model_misses++;
      if (model_misses >= gate_hold) begin
        if (model_held) count_track_drop[(gate_hold>2)?2 : gate_hold]++;
        model_held = 1'b0;
      end else if (model_held) begin
        count_track_keep_miss++;
      end
    end
  endfunction

  function automatic void check_outputs();
    // Range result
    if (result_expect.size() > 0 && result_expect[0].due < cycle) begin
      errors++;
      $error("tb_range: range result due in cycle %0d is missing", result_expect[0].due);
      void'(result_expect.pop_front());
    end
    if (range_regs_valid) begin
      if (result_expect.size() == 0 || result_expect[0].due != cycle) begin
        errors++;
        $error("tb_range: unexpected range result in cycle %0d", cycle);
      end else begin
        result_expect_t expect_result;
        expect_result = result_expect.pop_front();
        checks++;
        if (range_regs_result.nav_stale != expect_result.stale
            || int'(range_regs_result.depth_mm) != expect_result.depth
            || int'(range_regs_result.horiz_mm) != expect_result.horiz) begin
          errors++;
          $error(
              "tb_range: W %0d sine %0d n %0d: got stale %0b depth %0d horiz %0d, expected %0b %0d %0d",
              expect_result.water, expect_result.sine, expect_result.index,
              range_regs_result.nav_stale, int'(range_regs_result.depth_mm),
              int'(range_regs_result.horiz_mm), expect_result.stale, expect_result.depth,
              expect_result.horiz);
        end
        if (expect_result.has_float) begin
          real   depth_error;
          real   horiz_error;
          string text;
          depth_error = real'(int'(range_regs_result.depth_mm)) - expect_result.float_depth;
          horiz_error = real'(int'(range_regs_result.horiz_mm)) - expect_result.float_horiz;
          if (depth_error < 0.0) depth_error = -depth_error;
          if (horiz_error < 0.0) horiz_error = -horiz_error;
          text = $sformatf(
              "W %0d sine %0d n %0d: %0d mm against %.3f mm",
              expect_result.water,
              expect_result.sine,
              expect_result.index,
              int'(range_regs_result.depth_mm),
              expect_result.float_depth
          );
          if (depth_error > worst_depth_error) begin
            worst_depth_error = depth_error;
            worst_depth_case  = text;
          end
          if (horiz_error > worst_horiz_error) begin
            worst_horiz_error = horiz_error;
            worst_horiz_case = $sformatf(
                "W %0d sine %0d n %0d: %0d mm against %.3f mm",
                expect_result.water,
                expect_result.sine,
                expect_result.index,
                int'(range_regs_result.horiz_mm),
                expect_result.float_horiz
            );
          end
          vectors_checked++;
        end
      end
    end

    // Tracker pulse
    if (track_expect.size() > 0 && track_expect[0].due < cycle) begin
      errors++;
      $error("tb_range: tracker pulse due in cycle %0d is missing", track_expect[0].due);
      void'(track_expect.pop_front());
    end
    if (range_capture_track.valid) begin
      if (track_expect.size() == 0 || track_expect[0].due != cycle) begin
        errors++;
        $error("tb_range: unexpected tracker pulse in cycle %0d", cycle);
      end else begin
        track_expect_t expect_track;
        expect_track = track_expect.pop_front();
        checks++;
        if (range_capture_track.hold != expect_track.hold
            || (expect_track.hold && int'(range_capture_track.delay) != expect_track.delay)) begin
          errors++;
          $error("tb_range: tracker hold %0b delay %0d, expected %0b %0d", range_capture_track.hold,
                 range_capture_track.delay, expect_track.hold, expect_track.delay);
        end
      end
    end
  endfunction

  // The unit drops beats one a cycle, but the ready must be the same as if
  // a match or a flush removed its beats at once
  function automatic void check_ready();
    bit expect_ready;
    expect_ready = model_fifo.size() < NAV_DEPTH;
    if (s_nav_tready != expect_ready) begin
      errors++;
      $error("tb_range: s_nav_tready %0b with %0d beats held", s_nav_tready, model_fifo.size());
    end
    if (s_nav_tvalid && !s_nav_tready) count_full++;
  endfunction

  bit reset_prev = 1'b1;

  always @(posedge clk) begin
    reset_prev <= !rst_n;
    if (!rst_n) begin
      if (s_nav_tready) begin
        errors++;
        $error("tb_range: s_nav_tready high in reset");
      end
      model_reset();
    end else begin
      check_outputs();
      check_ready();

      if (capture_range_gate_end) begin
        gate_cycle   = cycle;
        gate_index   = int'(regs_range_settings.group_index);
        gate_target  = int'(regs_range_settings.track_target);
        gate_step    = int'(regs_range_settings.track_step);
        gate_hold    = int'(regs_range_settings.track_hold);
        record_final = 1'b0;
        model_match(int'(capture_range_shot.seq[TAG_W-1:0]));
      end

      if (s_nav_tvalid && s_nav_tready) begin
        if (reset_prev) count_first_cycle++;
        if (regs_range_flush) begin
          count_flushed++;
        end else begin
          model_fifo.push_back('{tag: int'(s_nav_tdata[15:0]),
                               sine: int'($signed(s_nav_tdata[31:16]))});
        end
      end
      // A flush shorter than the beats held leaves a drain after it
      if (regs_range_flush) begin
        if (!flush_prev) begin
          flush_beats  = model_fifo.size();
          flush_length = 0;
        end
        flush_length++;
        count_flushed += model_fifo.size();
        model_fifo.delete();
      end else if (flush_prev && flush_beats > flush_length) begin
        count_flush_drain++;
      end
      flush_prev = regs_range_flush;

      if (accum_range_valid) begin
        record_final = accum_range_result.final_shot;
        record_delay = int'(accum_range_result.delay);
        if (!record_final) count_non_final++;
      end

      if (surf_range_valid && record_final) begin
        model_track(surf_range_result.lane[surf_range_result.use_nir]);
        track_expect.push_back('{due: cycle + TRACK_AFTER, hold: model_held, delay: model_value
                               });
        if (cycle + TRACK_AFTER > gate_cycle + TRACK_LAST) begin
          errors++;
          $error("tb_range: surface result too late for the tracker deadline");
        end
      end

      if (bottom_range_valid) begin
        result_expect_t expect_result;
        range_model(longint'(bottom_range_result.water_path), gate_sine, gate_index,
                    bottom_range_result.found, expect_result.depth, expect_result.horiz);
        expect_result.due = cycle + DEPTH_LATENCY;
        expect_result.stale = gate_stale;
        expect_result.has_float = vector_active;
        expect_result.float_depth = vector_depth;
        expect_result.float_horiz = vector_horiz;
        expect_result.water = int'(bottom_range_result.water_path);
        expect_result.sine = gate_sine;
        expect_result.index = gate_index;
        result_expect.push_back(expect_result);
        if (cycle + DEPTH_LATENCY > gate_cycle + RESULT_LAST) begin
          errors++;
          $error("tb_range: result latency misses E + 120");
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------

  logic   [SEQ_W-1:0] seq_next = '0;
  longint             last_gate_end = -1000;
  longint             earliest_gate = 0;
  bit                 beat_queued           [logic [SEQ_W-1:0]];

  // Settings for the next gate
  int                 set_index = 5_620_480;
  int                 set_target = 0;
  int                 set_step = 64;
  int                 set_hold = 8;

  task automatic wait_after(longint target);
    while (cycle < target) @(posedge clk);
  endtask

  function automatic int random_int(int low, int high);
    return int'($urandom_range(high, low));
  endfunction

  function automatic bit chance(int percent);
    return random_int(0, 99) < percent;
  endfunction

  task automatic drive_idle();
    regs_range_flush       <= 1'b0;
    capture_range_gate_end <= 1'b0;
    accum_range_valid      <= 1'b0;
    surf_range_valid       <= 1'b0;
    bottom_range_valid     <= 1'b0;
  endtask

  function automatic void queue_beat(logic [SEQ_W-1:0] seq, int sine, longint not_before);
    nav_queue.push_back('{tag: int'(seq[TAG_W-1:0]), sine: sine, not_before: not_before});
    beat_queued[seq] = 1'b1;
  endfunction

  function automatic void queue_tag(int tag, int sine, longint not_before);
    nav_queue.push_back('{tag: tag & TAG_MASK, sine: sine, not_before: not_before});
  endfunction

  function automatic int random_sine();
    case (random_int(
        0, 9
    ))
      0, 1, 2: return random_int(-32768, 32767);
      3: begin
        int corner[4] = '{-32768, -32767, 0, 32767};
        return corner[random_int(0, 3)];
      end
      default: return random_int(-16384, 16384);
    endcase
  endfunction

  function automatic int random_water();
    case (random_int(
        0, 9
    ))
      0, 1, 2: return random_int(0, (1 << WATER_PATH_W) - 1);
      3, 4: return random_int(0, 1000);
      default: return random_int(0, 210_000);
    endcase
  endfunction

  function automatic int random_delay();
    case (random_int(
        0, 4
    ))
      0: return random_int(0, 100);
      1: return random_int(65_435, 65_535);
      default: return random_int(0, 65_535);
    endcase
  endfunction

  function automatic gate_t random_gate(logic [SEQ_W-1:0] seq);
    gate_t gate;
    gate.seq = seq;
    gate.accum_at = random_int(1, 12);
    gate.bottom_at = random_int(BOTTOM_FIRST, 83);
    gate.surf_at = random_int(gate.accum_at + 1, gate.bottom_at - 1);
    gate.final_shot = chance(70);
    gate.delay = random_delay();
    gate.surf_found = chance(80);
    gate.use_nir = chance(50);
    gate.pos = chance(50) ? random_int(0, (1 << POS_W) - 1) :
        int'(clamp(longint'(set_target) + random_int(-40_000, 40_000), 0, (1 << POS_W) - 1));
    gate.bottom_found = chance(85);
    gate.water = (gate.bottom_found || chance(50)) ? random_water() : 0;
    gate.reset_at = -1;
    return gate;
  endfunction

  function automatic longint next_gate_at(int gap);
    longint at;
    at = last_gate_end + gap;
    if (at < cycle + 16) at = cycle + 16;
    if (at < earliest_gate) at = earliest_gate;
    return at;
  endfunction

  function automatic surf_lane_t random_lane(bit found, int pos);
    surf_lane_t lane;
    lane = '0;
    if (found) begin
      lane.found    = 1'b1;
      lane.bin      = BIN_W'($urandom);
      lane.frac     = (FRAC_W + 1)'($urandom);
      lane.pos      = POS_W'(pos);
      lane.amp      = FILT_W'($urandom_range(1 << 20, 1));
      lane.width    = WIDTH_W'($urandom_range(63, 1));
      lane.clipped  = 1'(($urandom));
      lane.edge_hit = 1'($urandom);
    end
    return lane;
  endfunction

  // The nav source drops what it holds. Half of the resets end with the
  // beat of the first shot after them on offer.
  task automatic pulse_reset(int hold);
    #2;
    rst_n = 1'b0;
    drive_idle();
    nav_queue.delete();
    beat_queued.delete();
    s_nav_tvalid <= 1'b0;
    if (chance(50)) begin
      queue_beat('0, random_sine(), 0);
      count_reset_beat++;
    end
    repeat (hold) @(posedge clk);
    rst_n <= 1'b1;
    earliest_gate = cycle + 16;
    last_gate_end = cycle - GATE_GAP_MIN;
    count_resets++;
  endtask

  // One gate: the settings, the end-of-gate pulse and the three results.
  // Every signal takes one assignment per edge, because a second one in the
  // same time step is not ordered alike by every simulator.
  task automatic drive_gate(longint at, gate_t gate);
    int last;

    wait_after(at - 11);
    begin
      proc_set_t settings;
      settings              = proc_set_t'({$bits(proc_set_t) / 32 + 1{$urandom}});
      settings.group_index  = INDEX_W'(set_index);
      settings.track_target = POS_W'(set_target);
      settings.track_step   = DELAY_W'(set_step);
      settings.track_hold   = HOLD_W'(set_hold);
      regs_range_settings <= settings;
    end

    last = (gate.reset_at > gate.bottom_at) ? gate.reset_at : gate.bottom_at + 1;
    for (int offset = 0; offset <= last; offset++) begin
      wait_after(at + offset - 1);
      if (offset == gate.reset_at) begin
        pulse_reset(random_int(2, 6));
        return;
      end

      capture_range_gate_end <= (offset == 0);
      accum_range_valid      <= (offset == gate.accum_at);
      surf_range_valid       <= (offset == gate.surf_at);
      bottom_range_valid     <= (offset == gate.bottom_at);

      if (offset == 0) begin
        shot_info_t shot;
        shot     = shot_info_t'({$bits(shot_info_t) / 32 + 1{$urandom}});
        shot.seq = gate.seq;
        capture_range_shot <= shot;
      end
      if (offset == gate.accum_at) begin
        acc_result_t result;
        result            = acc_result_t'({$bits(acc_result_t) / 32 + 1{$urandom}});
        result.final_shot = gate.final_shot;
        result.delay      = DELAY_W'(gate.delay);
        accum_range_result <= result;
      end
      if (offset == gate.surf_at) begin
        surf_result_t result;
        result.use_nir = gate.use_nir && gate.surf_found;
        if (result.use_nir) begin
          result.lane[LANE_NIR]   = random_lane(1'b1, gate.pos);
          result.lane[LANE_GREEN] = random_lane(chance(50), random_int(0, (1 << POS_W) - 1));
        end else begin
          result.lane[LANE_NIR]   = random_lane(1'b0, 0);
          result.lane[LANE_GREEN] = random_lane(gate.surf_found, gate.pos);
        end
        surf_range_result <= result;
      end
      if (offset == gate.bottom_at) begin
        bottom_result_t result;
        result            = bottom_result_t'({$bits(bottom_result_t) / 32 + 1{$urandom}});
        result.found      = gate.bottom_found;
        result.water_path = WATER_PATH_W'(gate.water);
        bottom_range_result <= result;
      end
    end
    // Return after the monitor has seen the last pulse
    wait_after(at + last);
    gates_driven++;
    last_gate_end = at;
  endtask

  // Gates are driven by one process, so that the task body is compiled once
  longint gate_at_queue    [$];
  gate_t  gate_queue       [$];
  int     gates_posted = 0;
  int     gates_done = 0;

  initial begin
    forever begin
      wait (gate_queue.size() > 0);
      drive_gate(gate_at_queue.pop_front(), gate_queue.pop_front());
      gates_done++;
    end
  end

  task automatic run_gate(longint at, gate_t gate);
    gate_at_queue.push_back(at);
    gate_queue.push_back(gate);
    gates_posted++;
    wait (gates_done == gates_posted);
  endtask

  // A flush with no shot in flight
  task automatic run_flush(int length);
    wait_after(last_gate_end + RESULT_LAST + 3);
    regs_range_flush <= 1'b1;
    wait_after(cycle + length);
    regs_range_flush <= 1'b0;
    earliest_gate = cycle + SETTLE_CYCLES;
  endtask

  // A normal gate whose beat was queued well ahead
  task automatic simple_gate(int sine, int lead = 60);
    longint at;
    gate_t  gate;
    at = next_gate_at(random_int(GATE_GAP_MIN, 220));
    queue_beat(seq_next, sine, at - lead);
    gate = random_gate(seq_next);
    run_gate(at, gate);
    seq_next++;
  endtask

  // --------------------------------------------------------------------------
  // Directed: nav matching
  // --------------------------------------------------------------------------

  task automatic directed_nav();
    longint at;

    // Basic matches
    for (int i = 0; i < 8; i++) simple_gate(random_sine());

    // The longest matches, sixteen earlier beats and then fifteen with the
    // shot's own, meet the earliest bottom result
    for (int own = 0; own < 2; own++) begin
      gate_t gate;
      nav_idle_percent = 0;
      for (int i = NAV_DEPTH - own; i > 0; i--) begin
        queue_tag(int'(seq_next) - i, random_sine(), cycle);
      end
      if (own == 1) queue_beat(seq_next, random_sine(), cycle);
      wait_after(cycle + 2 * NAV_DEPTH);
      nav_idle_percent = 20;
      at = next_gate_at(GATE_GAP_MIN);
      gate = random_gate(seq_next);
      gate.surf_at = random_int(gate.accum_at + 1, BOTTOM_FIRST - 1);
      gate.bottom_at = BOTTOM_FIRST;
      gate.bottom_found = 1'b1;
      gate.water = random_water();
      run_gate(at, gate);
      seq_next++;
    end

    // Missing beat: stale with the latest sine
    at = next_gate_at(GATE_GAP_MIN);
    run_gate(at, random_gate(seq_next));
    seq_next++;

    // Late beat, taken after the cutoff, then dropped as earlier by the next
    // shot, which is matched
    at = next_gate_at(GATE_GAP_MIN);
    queue_beat(seq_next, 1111, at + 2);
    run_gate(at, random_gate(seq_next));
    seq_next++;
    simple_gate(-2222);

    // Cutoff edges with an idle-free source: taken by E + 1, then one cycle
    // late
    nav_idle_percent = 0;
    wait_after(cycle + 40);
    at = next_gate_at(GATE_GAP_MIN);
    queue_beat(seq_next, 3333, at - 1);
    run_gate(at, random_gate(seq_next));
    seq_next++;
    at = next_gate_at(GATE_GAP_MIN);
    queue_beat(seq_next, 4444, at);
    run_gate(at, random_gate(seq_next));
    seq_next++;
    nav_idle_percent = 20;
    simple_gate(5555);

    // Earlier beats and a duplicate ahead of the shot's own beat
    at = next_gate_at(GATE_GAP_MIN);
    queue_tag(int'(seq_next) - 7, 1, at - 100);
    queue_tag(int'(seq_next) - 3, 2, at - 100);
    queue_tag(int'(seq_next) - 1, 3, at - 100);
    queue_beat(seq_next, -6666, at - 100);
    queue_beat(seq_next, 7777, at - 100);
    run_gate(at, random_gate(seq_next));
    seq_next++;
    simple_gate(-8888);

    // Several shots in air with a beam sine per shot
    for (int i = 0; i < 4; i++) queue_beat(seq_next + i, 1000 * (i + 1) - 9000, cycle);
    for (int i = 0; i < 12; i++) begin
      at = next_gate_at(random_int(GATE_GAP_MIN, 200));
      queue_beat(seq_next + 4, random_sine(), at - 30);
      run_gate(at, random_gate(seq_next));
      seq_next++;
      count_in_air++;
    end
    // Beats queued ahead are used by the next gates
    for (int i = 0; i < 4; i++) begin
      at = next_gate_at(GATE_GAP_MIN);
      run_gate(at, random_gate(seq_next));
      seq_next++;
    end

    // The shot's beat is missing and the next shot's beat is at the head
    at = next_gate_at(GATE_GAP_MIN);
    queue_beat(seq_next + 1, 12_345, at - 80);
    run_gate(at, random_gate(seq_next));
    seq_next++;
    at = next_gate_at(GATE_GAP_MIN);
    run_gate(at, random_gate(seq_next));
    seq_next++;

    // Full FIFO: twenty beats ahead, then their gates
    nav_idle_percent = 0;
    for (int i = 0; i < 20; i++) queue_beat(seq_next + i, random_sine(), cycle);
    wait_after(cycle + 40);
    nav_idle_percent = 20;
    for (int i = 0; i < 20; i++) begin
      at = next_gate_at(GATE_GAP_MIN);
      run_gate(at, random_gate(seq_next));
      seq_next++;
    end
  endtask

  // Tags that ran ahead while triggers were not counted, removed by a flush
  // of the given length, with beats arriving during the flush
  task automatic flush_case(int length);
    longint at;
    nav_idle_percent = 0;
    for (int i = 0; i < 6; i++) queue_tag(int'(seq_next) + i, 30_000 - i, cycle);
    wait_after(last_gate_end + RESULT_LAST);
    wait_after(cycle + 12);
    // Beats during the flush carry earlier tags, so that one that slips in
    // after a short flush is dropped at the next match
    queue_tag(int'(seq_next) - 2, 29_000, cycle + 1);
    queue_tag(int'(seq_next) - 1, 29_001, cycle + 1);
    run_flush(length);
    nav_idle_percent = 20;
    at = next_gate_at(GATE_GAP_MIN);
    queue_beat(seq_next, -1234, at - 40);
    run_gate(at, random_gate(seq_next));
    seq_next++;
    simple_gate(2345);
  endtask

  task automatic directed_flush();
    flush_case(1);
    flush_case(3);
    flush_case(9);
    flush_case(30);
  endtask

  // Sequence numbers across the 16-bit and 32-bit wraps, and the tag
  // distance of 32,767 (earlier) against 32,768 (later)
  task automatic directed_wrap();
    longint at;
    seq_next = 32'h0000_FFFC;
    for (int i = 0; i < 8; i++) simple_gate(random_sine());
    seq_next = 32'hFFFF_FFFD;
    for (int i = 0; i < 6; i++) simple_gate(random_sine());

    at = next_gate_at(GATE_GAP_MIN);
    queue_tag(int'(seq_next) - 32_767, 111, at - 80);
    queue_beat(seq_next, 222, at - 80);
    run_gate(at, random_gate(seq_next));
    seq_next++;

    // A beat 32,768 ahead stays at the head and the shots behind it go stale
    at = next_gate_at(GATE_GAP_MIN);
    queue_tag(int'(seq_next) + 32_768, 333, at - 80);
    queue_beat(seq_next, 444, at - 80);
    run_gate(at, random_gate(seq_next));
    seq_next++;
    simple_gate(555);
    run_flush(20);
    simple_gate(666);
  endtask

  // --------------------------------------------------------------------------
  // Directed: extreme group index, path and sine
  // --------------------------------------------------------------------------

  // Small indices drive the path past 2^33 and 2^41, where the depth and the
  // offset saturate for any cosine and any sine that is not 0
  task automatic directed_extreme();
    int indices[10] = '{1, 2, 3, 48, 49, 200, 12_494, 12_495, 4_194_304, 16_777_215};
    int sines[8] = '{0, 1, -1, 2, 128, -32_768, 32_767, 16_384};
    longint at;
    gate_t gate;
    foreach (indices[i]) begin
      foreach (sines[j]) begin
        set_index = indices[i];
        at = next_gate_at(GATE_GAP_MIN);
        queue_beat(seq_next, sines[j], at - 60);
        gate = random_gate(seq_next);
        gate.bottom_found = 1'b1;
        gate.water = (j < 6) ? (1 << WATER_PATH_W) - 1 : random_water();
        run_gate(at, gate);
        seq_next++;
      end
    end

    // Paths just above 2^41 (n = 1) and 2^33 (n = 12,000), whose low bits
    // alone would give small values
    for (int i = 0; i < 5; i++) begin
      int index_case[5] = '{1, 1, 1, 12_000, 12_000};
      int sine_case [5] = '{1, -1, 1, 0, 0};
      int water_case[5] = '{5_373, 5_373, 5_372, 251_833, 251_832};
      set_index = index_case[i];
      at = next_gate_at(GATE_GAP_MIN);
      queue_beat(seq_next, sine_case[i], at - 60);
      gate = random_gate(seq_next);
      gate.bottom_found = 1'b1;
      gate.water = water_case[i];
      run_gate(at, gate);
      seq_next++;
    end
    set_index = 5_620_480;
  endtask

  // --------------------------------------------------------------------------
  // Directed: tracker
  // --------------------------------------------------------------------------

  task automatic track_gate(bit final_shot, bit found, int delay, int pos);
    longint at;
    gate_t  gate;
    at = next_gate_at(GATE_GAP_MIN);
    queue_beat(seq_next, random_sine(), at - 60);
    gate            = random_gate(seq_next);
    gate.final_shot = final_shot;
    gate.surf_found = found;
    gate.delay      = delay;
    gate.pos        = pos;
    run_gate(at, gate);
    seq_next++;
  endtask

  task automatic directed_track();
    int target;
    target     = 100 * 256;
    set_target = target;
    set_step   = 64;

    // TRACK_HOLD 0 and 1: the first miss drops the value
    for (int hold = 0; hold < 2; hold++) begin
      set_hold = hold;
      track_gate(1'b1, 1'b1, 5000, target + 10 * 256);
      track_gate(1'b1, 1'b0, 5000, 0);
      track_gate(1'b1, 1'b0, 5000, 0);
      track_gate(1'b1, 1'b1, 6000, target - 10 * 256 - 1);
    end

    // TRACK_HOLD 3, with non-FINAL records that count no miss
    set_hold = 3;
    track_gate(1'b1, 1'b1, 7000, target);
    track_gate(1'b1, 1'b0, 7000, 0);
    track_gate(1'b1, 1'b0, 7000, 0);
    track_gate(1'b0, 1'b0, 7000, 0);
    track_gate(1'b0, 1'b1, 9000, target + 256);
    track_gate(1'b1, 1'b0, 7000, 0);
    track_gate(1'b1, 1'b0, 7000, 0);
    track_gate(1'b1, 1'b1, 7100, target + 3 * 256);
    track_gate(1'b1, 1'b0, 7000, 0);
    track_gate(1'b1, 1'b0, 7000, 0);
    track_gate(1'b1, 1'b1, 7200, target);
    track_gate(1'b1, 1'b0, 7000, 0);
    track_gate(1'b1, 1'b0, 7000, 0);
    track_gate(1'b1, 1'b0, 7000, 0);
    track_gate(1'b1, 1'b0, 7000, 0);

    // Step limits and fractions below the target
    set_hold = 8;
    track_gate(1'b1, 1'b1, 8000, target + 500 * 256);
    track_gate(1'b1, 1'b1, 8000, target - 500 * 256);
    track_gate(1'b1, 1'b1, 8000, target - 1);
    track_gate(1'b1, 1'b1, 8000, target + 255);
    set_step = 0;
    track_gate(1'b1, 1'b1, 8000, target + 500 * 256);
    set_step = 65_535;
    track_gate(1'b1, 1'b1, 8000, (1 << POS_W) - 1);
    track_gate(1'b1, 1'b1, 8000, 0);

    // Clamps at 0 and 65,535
    set_step = 64;
    track_gate(1'b1, 1'b1, 10, target - 64 * 256);
    track_gate(1'b1, 1'b1, 65_530, target + 64 * 256);
    set_step   = 65_535;
    set_target = 0;
    track_gate(1'b1, 1'b1, 65_535, (1 << POS_W) - 1);
    set_target = (1 << POS_W) - 1;
    track_gate(1'b1, 1'b1, 0, 0);
    set_target = target;
    set_step   = 64;
  endtask

  // --------------------------------------------------------------------------
  // Directed: reset in mid-traffic
  // --------------------------------------------------------------------------

  task automatic directed_reset();
    int     offsets[6] = '{0, 3, 10, 30, 60, 100};
    longint at;
    gate_t  gate;
    foreach (offsets[i]) begin
      for (int k = 0; k < 3; k++) queue_beat(seq_next + k, random_sine(), cycle);
      at = next_gate_at(GATE_GAP_MIN);
      gate = random_gate(seq_next);
      gate.reset_at = offsets[i];
      run_gate(at, gate);
      seq_next = '0;
      // After the reset no tracker value is held, and the latest sine is 0
      // unless the beat offered at the release matches
      at = next_gate_at(GATE_GAP_MIN);
      run_gate(at, random_gate(seq_next));
      seq_next++;
      simple_gate(random_sine());
    end
  endtask

  // --------------------------------------------------------------------------
  // Random
  // --------------------------------------------------------------------------

  task automatic random_gates(int count);
    longint at;
    gate_t  gate;
    for (int n = 0; n < count; n++) begin
      if (chance(10)) begin
        set_index = chance(75) ? random_int(INDEX_133, INDEX_136) : random_int(1, 16_777_215);
      end
      if (chance(10)) begin
        set_target = random_int(0, (1 << POS_W) - 1);
        set_step   = chance(10) ? 0 : (chance(70) ? random_int(1, 128) : random_int(0, 65_535));
        set_hold   = chance(60) ? random_int(0, 3) : random_int(0, 255);
      end
      if (chance(4)) run_flush(random_int(1, 24));

      at   = next_gate_at(random_int(GATE_GAP_MIN, 260));
      gate = random_gate(seq_next);
      if (chance(2)) gate.reset_at = random_int(0, 110);

      case (random_int(
          0, 19
      ))
        // Missing
        0, 1: ;
        // Late
        2, 3: queue_beat(seq_next, random_sine(), at + random_int(0, 30));
        // Earlier beats first
        4, 5: begin
          for (int i = random_int(1, 3); i > 0; i--) begin
            queue_tag(int'(seq_next) - random_int(1, 40), random_sine(), at - 100);
          end
          queue_beat(seq_next, random_sine(), at - random_int(20, 100));
        end
        // Shots ahead
        6, 7, 8: begin
          int ahead;
          ahead = random_int(1, 3);
          if (!beat_queued.exists(seq_next)) queue_beat(seq_next, random_sine(), at - 100);
          for (int i = 1; i <= ahead; i++) begin
            if (!beat_queued.exists(seq_next + i)) begin
              queue_beat(seq_next + i, random_sine(), at - random_int(0, 100));
            end
          end
          count_in_air++;
        end
        // Duplicate
        9: begin
          queue_beat(seq_next, random_sine(), at - 100);
          queue_beat(seq_next, random_sine(), at - 100);
        end
        // Any tag
        10:   queue_tag(random_int(0, TAG_MASK), random_sine(), at - 100);
        default: begin
          if (!beat_queued.exists(seq_next)) begin
            queue_beat(seq_next, random_sine(), at - random_int(2, 120));
          end
        end
      endcase

      run_gate(at, gate);
      if (gate.reset_at >= 0) begin
        seq_next = '0;
      end else begin
        beat_queued.delete(seq_next);
        seq_next = seq_next + (chance(5) ? random_int(2, 4) : 1);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Accuracy vectors
  // --------------------------------------------------------------------------

  task automatic run_vectors(string path);
    int     file;
    string  line;
    int     water;
    int     sine;
    int     index;
    real    depth;
    real    horiz;
    longint at;
    gate_t  gate;

    file = $fopen(path, "r");
    if (file == 0) begin
      errors++;
      $error("tb_range: cannot open %s", path);
      return;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%d %d %d %f %f", water, sine, index, depth, horiz) != 5) begin
        errors++;
        $error("tb_range: unreadable vector line '%s'", line);
        continue;
      end
      set_index = index;
      at = next_gate_at(GATE_GAP_MIN);
      queue_beat(seq_next, sine, at - 60);
      gate              = random_gate(seq_next);
      gate.bottom_found = 1'b1;
      gate.water        = water;
      vector_depth      = depth;
      vector_horiz      = horiz;
      vector_active     = 1'b1;
      run_gate(at, gate);
      seq_next++;
    end
    $fclose(file);
    wait_after(cycle + RESULT_LAST);
    vector_active = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  initial begin
    string       vectors;
    int          random_count;
    int unsigned failures;
    bit          accuracy_failed;

    foreach (count_track_drop[i]) count_track_drop[i] = 0;
    if (!$value$plusargs("gates=%d", random_count)) random_count = 300;

    rst_n = 1'b0;
    regs_range_settings = '0;
    capture_range_shot = '0;
    accum_range_result = '0;
    surf_range_result = '0;
    bottom_range_result = '0;
    s_nav_tdata = '0;
    drive_idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    accuracy_failed = 1'b0;
    if ($value$plusargs("vectors=%s", vectors)) begin
      run_vectors(vectors);
      $display("tb_range: %0d vectors, worst depth error %.3f mm (%s)", vectors_checked,
               worst_depth_error, worst_depth_case);
      $display("tb_range: worst horizontal offset error %.3f mm (%s)", worst_horiz_error,
               worst_horiz_case);
      if (vectors_checked == 0 || worst_depth_error > ERROR_LIMIT_MM
          || worst_horiz_error > ERROR_LIMIT_MM) begin
        accuracy_failed = 1'b1;
        $display("tb_range: accuracy limit of %.1f mm exceeded", ERROR_LIMIT_MM);
      end
    end else begin
      directed_nav();
      directed_flush();
      directed_wrap();
      directed_track();
      directed_extreme();
      directed_reset();
      random_gates(random_count);

      // Every case that the test claims to cover was seen
      if (count_matched == 0 || count_stale == 0 || count_stale_later == 0
          || count_dropped == 0 || count_flushed == 0 || count_flush_drain == 0
          || count_full == 0 || count_resets < 6 || count_track_drop[0] == 0
          || count_track_drop[1] == 0 || count_track_drop[2] == 0
          || count_track_keep_miss == 0 || count_clamp_low == 0 || count_clamp_high == 0
          || count_step_limited == 0 || count_non_final == 0 || count_in_air == 0
          || count_first_cycle == 0 || count_long_match < 2) begin
        errors++;
        $error("tb_range: coverage short");
      end
    end
    wait_after(cycle + RESULT_LAST + 4);

    if (result_expect.size() != 0 || track_expect.size() != 0) begin
      errors++;
      $error("tb_range: %0d results and %0d tracker pulses never came out", result_expect.size(),
             track_expect.size());
    end

    failures = u_dut.u_slr_range_chk.failures;
    $display(
        "tb_range: %0d gates, %0d matched, %0d stale (%0d at a later tag), %0d dropped (%0d long matches), %0d flushed",
        gates_driven, count_matched, count_stale, count_stale_later, count_dropped,
        count_long_match, count_flushed);
    $display(
        "tb_range: tracker drops by hold 0/1/3+ %0d/%0d/%0d, %0d misses held, clamps %0d/%0d, %0d step-limited",
        count_track_drop[0], count_track_drop[1], count_track_drop[2], count_track_keep_miss,
        count_clamp_low, count_clamp_high, count_step_limited);
    $display("tb_range: %0d resets, %0d full cycles, %0d checks, %0d errors, %0d checker failures",
             count_resets, count_full, checks, errors, failures);
    if (errors == 0 && failures == 0 && checks > 0 && !accuracy_failed) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    wait (cycle >= CYCLE_LIMIT);
    $error("tb_range: cycle limit of %0d reached", CYCLE_LIMIT);
    $display("TEST FAILED");
    $finish;
  end

endmodule
