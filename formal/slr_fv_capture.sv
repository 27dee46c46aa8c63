// ============================================================================
// slr_fv_capture.sv : capture unit shot order, gate timing and limits
// ============================================================================

// Every property is a bit of holds. A proof task checks the bits FIRST to
// FIRST + COUNT - 1 and assumes that all bits held in the cycle before, so
// that the tasks together prove all bits inductive from the first cycle
// after reset. One proof over all bits at once takes far longer than the
// tasks together.
module slr_fv_capture
  import slr_pkg::*;
  import slr_capture_pkg::*;
#(
    parameter int FIRST = 0,
    parameter int COUNT = 1
) (
    input logic clk,
    input logic rst_n,

    // Sample bus, T0 and time
    input logic [    CHANNELS-1:0][BEAT_SAMPLES-1:0][SAMPLE_W-1:0] adc_data,
    input logic [    CHANNELS-1:0]                                 adc_valid,
    input logic [    CHANNELS-1:0]                                 adc_trigger,
    input logic [BEAT_SAMPLES-1:0][    SAMPLE_W-1:0]               t0_data,
    input logic                                                    t0_valid,
    input logic [       TOD_W-1:0]                                 tod_time,

    // Register unit
    input logic       regs_capture_enable,
    input logic       regs_capture_commit_pending,
    input place_set_t regs_capture_place_sw,
    input place_set_t regs_capture_place_staged,

    // Tracker
    input track_t range_capture_track
);

  // --------------------------------------------------------------------------
  // Limits
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned SINCE_W       = 8;
  localparam int unsigned REF_W         = 2;
  // Cycles from now to the furthest nominal first gate cycle: a missing T0
  // at T0_NOMINAL 65,535 and a delay of 65,535 samples
  localparam int          NOMINAL_AHEAD = 2 ** 15;
  // Cycles a decided shot can wait to be bound
  localparam int          WAIT_MAX      = 2 ** 16;
  // Cycles the previous gate limit can lie ahead
  localparam int          PREV_AHEAD    = 2 ** 17;
  // T0 window end and nominal offset from the trigger, in cycles
  localparam int          WINDOW_MAX    = 2 ** (T0_WIN_W + 1) - 1;
  localparam int          OFFSET_MAX    = 2 ** (DELAY_W - LANE_SEL_W);
  // Cycles from a bus cycle to the output beat built from it
  localparam int unsigned OUT_LATENCY   = 4;
  localparam int          SAMPLE_MAX    = 2 ** SAMPLE_W - 1;
  // verilog_format: on

  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  logic started;

  slr_fv_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // --------------------------------------------------------------------------
  // Capture unit
  // --------------------------------------------------------------------------

  logic                    capture_regs_commit_step1;
  logic                    capture_regs_commit_step2;
  logic                    capture_regs_idle;
  logic                    capture_accum_valid;
  cap_beat_t               capture_accum_beat;
  shot_desc_t              capture_accum_desc;
  logic                    capture_regs_gate_end;
  shot_info_t              capture_regs_shot;
  cap_events_t             capture_regs_events;
  logic                    shot_seq_valid;
  logic        [SEQ_W-1:0] shot_seq_number;

  slr_capture u_capture (.*);

  // --------------------------------------------------------------------------
  // Assumptions: setting copies as the register unit keeps them
  // --------------------------------------------------------------------------

  // Proved on the register unit: the staged copy takes the software copy at
  // a commit step 1 pulse and may take it while disabled with no shot in
  // flight, and is otherwise held; the software copy is held from the
  // COMMIT write until step 1.
  place_set_t staged_q;
  place_set_t sw_q;
  logic       step1_q;
  logic       idle_off_q;
  logic       pending_q;
  logic       past_q;

  always_ff @(posedge clk) begin
    staged_q   <= regs_capture_place_staged;
    sw_q       <= regs_capture_place_sw;
    step1_q    <= capture_regs_commit_step1;
    idle_off_q <= !regs_capture_enable && capture_regs_idle;
    pending_q  <= regs_capture_commit_pending;
    past_q     <= started && rst_n;
  end

  always_comb begin
    if (started && past_q) begin
      assume (step1_q ? regs_capture_place_staged == sw_q
              : (regs_capture_place_staged == staged_q
                 || (idle_off_q && regs_capture_place_staged == sw_q)));
      assume (!(pending_q && !step1_q && !idle_off_q) || regs_capture_place_sw == sw_q);
    end
  end

  // --------------------------------------------------------------------------
  // Internal state
  // --------------------------------------------------------------------------

  cycle_t                         now;
  cycle_t                         bus;
  logic         [OCCUPANCY_W-1:0] count;
  logic         [     SLOT_W-1:0] alloc_ptr;
  logic         [     SLOT_W-1:0] place_ptr;
  logic         [     SLOT_W-1:0] stream_ptr;
  logic         [     SLOT_W-1:0] other_ptr;
  logic         [     SLOT_W-1:0] next_ptr;
  logic         [            1:0] allocated;
  logic         [            1:0] decided;
  logic         [            1:0] placed;
  shot_trig_t                     trig_entry   [2];
  t0_decision_t                   t0_entry     [2];
  gate_place_t                    place_entry  [2];
  logic                           alloc_s1;
  shot_trig_t                     shot_s1;
  t0_search_t                     search_s1;
  logic                           accept;
  logic                           search_open;
  logic         [     SLOT_W-1:0] search_slot;
  logic                           s1_valid;
  logic                           s2_valid;
  logic                           s3_valid;
  logic                           s4_valid;
  logic                           window;
  logic         [      REL_W-1:0] rel;
  logic                           retire;
  logic                           gate_open;
  logic                           live;
  cycle_t                         prev_next;
  cycle_t                         prev_tracked;
  logic                           track_wait;
  logic                           track_due;
  logic                           bind_start;

  assign now            = u_capture.now_q;
  assign bus            = u_capture.u_t0.bus_cycle_q;
  assign count          = u_capture.u_queue.count_q;
  assign alloc_ptr      = u_capture.u_queue.alloc_ptr_q;
  assign place_ptr      = u_capture.u_queue.place_ptr_q;
  assign stream_ptr     = u_capture.u_queue.stream_ptr_q;
  assign other_ptr      = stream_ptr + SLOT_W'(1);
  assign next_ptr       = place_ptr + SLOT_W'(1);
  assign allocated      = u_capture.u_queue.allocated_q;
  assign decided        = u_capture.u_queue.decided_q;
  assign placed         = u_capture.u_queue.placed_q;
  assign trig_entry[0]  = u_capture.u_queue.trig_q[0];
  assign trig_entry[1]  = u_capture.u_queue.trig_q[1];
  assign t0_entry[0]    = u_capture.u_queue.t0_q[0];
  assign t0_entry[1]    = u_capture.u_queue.t0_q[1];
  assign place_entry[0] = u_capture.u_queue.place_q[0];
  assign place_entry[1] = u_capture.u_queue.place_q[1];
  assign alloc_s1       = u_capture.u_trig.trig_queue_alloc_s1;
  assign shot_s1        = u_capture.u_trig.trig_queue_shot_s1;
  assign search_s1      = u_capture.u_trig.trig_t0_search_s1;
  assign accept         = u_capture.u_trig.trigger_accepted;
  assign search_open    = u_capture.u_t0.search_open_q;
  assign search_slot    = u_capture.u_t0.search_slot_q;
  assign s1_valid       = u_capture.u_place.s1_valid_q;
  assign s2_valid       = u_capture.u_place.s2_valid_q;
  assign s3_valid       = u_capture.u_place.s3_valid_q;
  assign s4_valid       = u_capture.u_place.s4_valid_q;
  assign window         = u_capture.u_stream.window_q;
  assign rel            = u_capture.u_stream.rel_q;
  assign retire         = u_capture.u_stream.stream_queue_retire;
  assign gate_open      = u_capture.u_stream.gate_open;
  assign live           = u_capture.u_place.gate_prev_live_q;
  assign prev_next      = u_capture.u_place.gate_prev_next_q;
  assign prev_tracked   = u_capture.u_place.gate_prev_tracked_q;
  assign track_wait     = u_capture.u_place.track_wait;
  assign track_due      = u_capture.u_place.track_due;
  assign bind_start     = u_capture.u_place.bind_start;

  // --------------------------------------------------------------------------
  // Time helpers
  // --------------------------------------------------------------------------

  // a is at or after b on the modular cycle count
  function automatic logic not_before(input cycle_t a, input cycle_t b);
    cycle_t difference;
    difference = a - b;
    return !difference[CYCLE_W-1];
  endfunction

  // a - b lies in low..high on the modular cycle count
  function automatic logic in_span(input cycle_t a, input cycle_t b, input int low, input int high);
    cycle_t difference;
    difference = a - b - CYCLE_W'(low);
    return difference <= CYCLE_W'(high - low);
  endfunction

  function automatic cycle_t sample_cycle(input stime_t sample);
    return sample[STIME_W-1:LANE_SEL_W];
  endfunction

  function automatic cycle_t gate_first(input cycle_t base);
    return base + CYCLE_W'(BASELINE_CYCLES);
  endfunction

  function automatic cycle_t gate_last(input cycle_t base, input logic [LANE_SEL_W-1:0] lane);
    return base + CYCLE_W'(BASELINE_CYCLES + GATE_BEATS - 1) + CYCLE_W'(lane != '0);
  endfunction

  // --------------------------------------------------------------------------
  // Queue shape
  // --------------------------------------------------------------------------

  // The queue terms below name the two entries of the reduced build
  if (SHOT_QUEUE_DEPTH != 2) begin : g_bad_depth
    $error("slr_fv_capture: written for a shot queue of 2");
  end

  logic               alloc_a;
  logic               alloc_b;
  logic         [1:0] n_alloc;
  logic               placed_a;
  logic               placed_b;
  logic         [1:0] n_placed;
  logic               busy;
  logic               ready_p;
  logic               ready_n;
  logic         [2:0] engine_stage;
  gate_place_t        place_a;
  gate_place_t        place_b;
  shot_trig_t         trig_a;
  shot_trig_t         trig_p;
  t0_decision_t       t0_p;
  t0_decision_t       t0_n;
  cycle_t             last_a;

  assign alloc_a      = allocated[stream_ptr];
  assign alloc_b      = allocated[other_ptr];
  assign n_alloc      = 2'(alloc_a) + 2'(alloc_b);
  assign placed_a     = alloc_a && placed[stream_ptr];
  assign placed_b     = alloc_b && placed[other_ptr];
  assign n_placed     = 2'(placed_a) + 2'(placed_b);
  assign busy         = s1_valid || s2_valid || s3_valid || s4_valid;
  assign ready_p      = allocated[place_ptr] && decided[place_ptr] && !placed[place_ptr];
  assign ready_n      = allocated[next_ptr] && decided[next_ptr] && !placed[next_ptr];
  assign engine_stage = s1_valid ? 3'd1 : s2_valid ? 3'd2 : s3_valid ? 3'd3 : 3'd4;
  assign place_a      = place_entry[stream_ptr];
  assign place_b      = place_entry[other_ptr];
  assign trig_a       = trig_entry[stream_ptr];
  assign trig_p       = trig_entry[place_ptr];
  assign t0_p         = t0_entry[place_ptr];
  assign t0_n         = t0_entry[next_ptr];
  assign last_a       = gate_last(place_a.base_cycle, place_a.lane);

  // Decided shots waiting to be bound
  logic [1:0] waiting;

  for (genvar slot = 0; slot < 2; slot++) begin : g_waiting
    assign waiting[slot] = allocated[slot] && decided[slot] && !placed[slot]
                         && !(busy && place_ptr == SLOT_W'(slot));
  end

  // Youngest gate with a placement, written or about to be written
  logic                    young_valid;
  cycle_t                  young_base;
  logic   [LANE_SEL_W-1:0] young_lane;

  always_comb begin
    young_valid = 1'b1;
    young_base  = place_a.base_cycle;
    young_lane  = place_a.lane;
    if (s4_valid) begin
      young_base = u_capture.u_place.s4_base_q;
      young_lane = u_capture.u_place.s4_lane_q;
    end else if (placed_b) begin
      young_base = place_b.base_cycle;
      young_lane = place_b.lane;
    end else if (!placed_a) begin
      young_valid = 1'b0;
    end
  end

  cycle_t s1_bind;
  stime_t s1_sample;
  cycle_t s2_bind_gate;
  cycle_t s2_nominal;
  cycle_t s2_first;
  cycle_t s3_first;
  cycle_t s4_base;

  assign s1_bind      = u_capture.u_place.s1_bind_q;
  assign s1_sample    = u_capture.u_place.s1_t0_sample_q;
  assign s2_bind_gate = u_capture.u_place.s2_bind_gate_q;
  assign s2_nominal   = u_capture.u_place.s2_nominal_cycle;
  assign s2_first     = u_capture.u_place.s2_first;
  assign s3_first     = u_capture.u_place.s3_first_q;
  assign s4_base      = u_capture.u_place.s4_base_q;

  // --------------------------------------------------------------------------
  // Reference: last gate closed
  // --------------------------------------------------------------------------

  logic [SINCE_W-1:0] since_q;
  logic               seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '0;
      seen_q  <= 1'b0;
    end else if (retire) begin
      since_q <= SINCE_W'(1);
      seen_q  <= 1'b1;
    end else if (seen_q && since_q != SINCE_MAX) begin
      since_q <= since_q + 1'b1;
    end
  end

  // Last bus cycle of the latest gate closed, while the count is exact
  cycle_t closed_last;
  logic   closed_recent;

  assign closed_last   = now - CYCLE_W'(since_q);
  assign closed_recent = seen_q && since_q != SINCE_MAX;

  // The first gate cycle a shot in the engine gets lies after the gate ahead
  // of it, or after the last gate closed
  function automatic logic first_in_order(input cycle_t first, input int lead);
    if (placed_a) begin
      return in_span(first, last_a + CYCLE_W'(GATE_SPACING), 0, NOMINAL_AHEAD - GATE_SPACING);
    end
    return in_span(
        first, now, lead, NOMINAL_AHEAD
    ) && (!closed_recent || in_span(
        first, closed_last + CYCLE_W'(GATE_SPACING), 0, NOMINAL_AHEAD + 2 ** SINCE_W
    ));
  endfunction

  // End-of-gate pulses
  logic [SINCE_W-1:0] since_end_q;
  logic               seen_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_end_q <= '0;
      seen_end_q  <= 1'b0;
    end else if (capture_regs_gate_end) begin
      since_end_q <= SINCE_W'(1);
      seen_end_q  <= 1'b1;
    end else if (seen_end_q && since_end_q != SINCE_MAX) begin
      since_end_q <= since_end_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Reference: accepted shots in trigger order
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [K_W-1:0]     k;
    logic [COUNT_W-1:0] shots;
    logic [DELAY_W-1:0] delay_min;
    logic [DELAY_W-1:0] delay_max;
    logic               marked;
  } shot_ref_t;

  // Fields of the shot accepted before each one
  typedef struct packed {
    logic               valid;
    logic [K_W-1:0]     k;
    logic [COUNT_W-1:0] shots;
    logic [DELAY_W-1:0] delay_min;
    logic [DELAY_W-1:0] delay_max;
  } pred_ref_t;

  function automatic shot_ref_t ref_of(input shot_trig_t trig);
    return
    '{
        seq: trig.seq,
        k: trig.k,
        shots: trig.shots,
        delay_min: trig.delay_min,
        delay_max: trig.delay_max,
        marked: trig.marked
    }
    ;
  endfunction

  function automatic pred_ref_t pred_of(input shot_ref_t shot);
    return
    '{
        valid: 1'b1,
        k: shot.k,
        shots: shot.shots,
        delay_min: shot.delay_min,
        delay_max: shot.delay_max
    }
    ;
  endfunction

  // A shot starts a sequence or continues the one of the shot before it
  function automatic logic in_sequence(input shot_ref_t shot, input pred_ref_t pred);
    return shot.shots >= COUNT_W'(1) && shot.shots <= COUNT_W'(MAX_SHOTS)
        && COUNT_W'(shot.k) < shot.shots
        && (shot.k == '0 || (pred.valid && shot.k == pred.k + 1'b1 && shot.shots == pred.shots
                             && shot.delay_min == pred.delay_min
                             && shot.delay_max == pred.delay_max));
  endfunction

  shot_ref_t                     new_ref;
  shot_ref_t [        REF_W-1:0] ref_q;
  pred_ref_t [        REF_W-1:0] ref_pred_q;
  logic      [  $clog2(REF_W):0] ref_count_q;
  logic      [$clog2(REF_W)-1:0] ref_head_q;
  pred_ref_t                     last_ref_q;
  logic      [$clog2(REF_W)-1:0] ref_tail;
  logic      [  $clog2(REF_W):0] ref_count_next;

  always_comb begin
    new_ref.seq       = u_capture.u_trig.seq_q;
    new_ref.k         = u_capture.u_trig.k_q;
    new_ref.shots     = u_capture.u_trig.shots_clamped;
    new_ref.delay_min = u_capture.u_trig.copy.delay_min;
    new_ref.delay_max = u_capture.u_trig.copy.delay_max;
    new_ref.marked    = u_capture.u_trig.commit_marked;
  end

  assign ref_tail = ref_head_q + ($clog2(REF_W))'(ref_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= '0;
      ref_head_q  <= '0;
      last_ref_q  <= '0;
    end else begin
      ref_count_q <= ref_count_q + ($clog2(REF_W) + 1)'(accept) - ($clog2(REF_W) + 1)'(retire);
      if (retire) begin
        ref_head_q <= ref_head_q + 1'b1;
      end
      if (accept) begin
        last_ref_q <= pred_of(new_ref);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      ref_q[ref_tail]      <= new_ref;
      ref_pred_q[ref_tail] <= last_ref_q;
    end
  end

  shot_ref_t ref_head;
  shot_ref_t ref_second;
  shot_ref_t ref_youngest;
  pred_ref_t pred_head;
  pred_ref_t pred_second;
  pred_ref_t pred_youngest;

  assign ref_head      = ref_q[ref_head_q];
  assign ref_second    = ref_q[ref_head_q+1'b1];
  assign ref_youngest  = ref_q[ref_head_q+($clog2(REF_W))'(ref_count_q)-1'b1];
  assign pred_head     = ref_pred_q[ref_head_q];
  assign pred_second   = ref_pred_q[ref_head_q+1'b1];
  assign pred_youngest = ref_pred_q[ref_head_q+($clog2(REF_W))'(ref_count_q)-1'b1];
  // Reference position of the oldest shot not yet bound
  logic [  $clog2(REF_W):0] unbound_first;
  logic [$clog2(REF_W)-1:0] ref_unbound;

  assign unbound_first = ($clog2(REF_W) + 1)'(n_placed) + ($clog2(REF_W) + 1)'(busy);
  assign ref_unbound   = ref_head_q + ($clog2(REF_W))'(unbound_first);

  // Copy the next trigger with k above 0 takes: the staged copy, which
  // takes the software copy after a step 1 pulse
  place_set_t next_copy;

  assign next_copy = capture_regs_commit_step1 ? regs_capture_place_sw : regs_capture_place_staged;

  function automatic logic [COUNT_W-1:0] shots_of(input logic [COUNT_W-1:0] shots);
    if (shots == '0) begin
      return COUNT_W'(1);
    end else if (shots > COUNT_W'(MAX_SHOTS)) begin
      return COUNT_W'(MAX_SHOTS);
    end
    return shots;
  endfunction

  // Limits of the last shot bound, whose delay the next shot of its
  // sequence reuses
  logic               bound_valid_q;
  logic [DELAY_W-1:0] bound_min_q;
  logic [DELAY_W-1:0] bound_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_q <= 1'b0;
      bound_min_q   <= '0;
      bound_max_q   <= '0;
    end else if (bind_start) begin
      bound_valid_q <= 1'b1;
      bound_min_q   <= trig_p.delay_min;
      bound_max_q   <= trig_p.delay_max;
    end
  end

  function automatic logic in_limits(input logic [DELAY_W-1:0] delay, input logic [DELAY_W-1:0] low,
                                     input logic [DELAY_W-1:0] high);
    return low > high || (delay >= low && delay <= high);
  endfunction

  // --------------------------------------------------------------------------
  // Reference: gates opened, closed and streamed
  // --------------------------------------------------------------------------

  logic                  opened_q;
  shot_ref_t             opened_ref_q;
  logic      [      1:0] retire_d;
  logic      [SEQ_W-1:0] retire_seq_d1_q;
  logic      [SEQ_W-1:0] retire_seq_d2_q;
  logic                  step2_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q    <= 1'b0;
      retire_d    <= '0;
      step2_due_q <= 1'b0;
    end else begin
      if (gate_open) begin
        opened_q <= 1'b1;
      end
      retire_d    <= {retire_d[0], retire};
      step2_due_q <= gate_open && ref_head.marked;
    end
  end

  always_ff @(posedge clk) begin
    if (gate_open) begin
      opened_ref_q <= ref_head;
    end
    retire_seq_d1_q <= ref_head.seq;
    retire_seq_d2_q <= retire_seq_d1_q;
  end

  // Gate beat flags of the bus cycle, and the same OUT_LATENCY cycles back
  typedef struct packed {
    logic beat;
    logic first;
    logic last;
  } frame_t;

  frame_t                   frame_bus;
  frame_t [OUT_LATENCY-1:0] frame_d;

  assign frame_bus = '{
          beat: u_capture.u_stream.bus_ctl.beat,
          first: u_capture.u_stream.bus_ctl.beat_first,
          last: u_capture.u_stream.bus_ctl.beat_last
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_d <= '0;
    end else begin
      frame_d <= {frame_d[OUT_LATENCY-2:0], frame_bus};
    end
  end

  // Gate counts of a beat stream: in a gate, beats so far, idle cycles since
  // the last beat (held at IDLE_CAP)
  localparam int unsigned IDLE_CAP = GATE_SPACING - 1;
  localparam int unsigned IDLE_W = $clog2(IDLE_CAP + 1);

  typedef struct packed {
    logic                 in_gate;
    logic [GATE_BEAT_W:0] beats;
    logic [IDLE_W-1:0]    idle;
  } frame_count_t;

  localparam frame_count_t COUNT_RESET = '{in_gate: 1'b0, beats: '0, idle: IDLE_W'(IDLE_CAP)};

  function automatic frame_count_t count_next(input frame_count_t counts, input frame_t frame);
    frame_count_t next;
    next = counts;
    if (frame.beat) begin
      next.in_gate = !frame.last;
      next.beats   = (frame.first ? '0 : counts.beats) + 1'b1;
      next.idle    = '0;
    end else if (counts.idle != IDLE_W'(IDLE_CAP)) begin
      next.idle = counts.idle + 1'b1;
    end
    return next;
  endfunction

  // A beat continues its gate or starts one after the idle cycles, and the
  // last beat is beat GATE_BEATS - 1
  function automatic logic frame_fits(input frame_t frame, input frame_count_t counts);
    logic [GATE_BEAT_W:0] index;
    index = frame.first ? '0 : counts.beats;
    return (!counts.in_gate || (frame.beat && !frame.first))
        && (!frame.beat || frame.first == !counts.in_gate)
        && (!frame.beat || frame.last == (index == (GATE_BEAT_W + 1)'(GATE_BEATS - 1)))
        && (!(frame.beat && frame.first) || counts.idle == IDLE_W'(IDLE_CAP))
        && (counts.in_gate ? (counts.beats >= (GATE_BEAT_W + 1)'(1)
                             && counts.beats < (GATE_BEAT_W + 1)'(GATE_BEATS)
                             && counts.idle == '0)
            : (counts.beats == '0 || counts.beats == (GATE_BEAT_W + 1)'(GATE_BEATS)))
        && counts.idle <= IDLE_W'(IDLE_CAP);
  endfunction

  frame_t                         frame_out;
  frame_count_t                   out_count_q;
  frame_count_t                   bus_count_q;
  frame_count_t [OUT_LATENCY-1:0] bus_count_d;
  logic                           out_first;

  assign frame_out = '{
          beat: capture_accum_valid,
          first: capture_accum_beat.first,
          last: capture_accum_beat.last
      };
  assign out_first = capture_accum_valid && capture_accum_beat.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= COUNT_RESET;
      bus_count_q <= COUNT_RESET;
      bus_count_d <= {OUT_LATENCY{COUNT_RESET}};
    end else begin
      out_count_q <= count_next(out_count_q, frame_out);
      bus_count_q <= count_next(bus_count_q, frame_bus);
      bus_count_d <= {bus_count_d[OUT_LATENCY-2:0], bus_count_q};
    end
  end

  // Shots of the output gates in sequence order
  pred_ref_t out_prev_q;
  shot_ref_t out_shot;

  always_comb begin
    out_shot           = '0;
    out_shot.seq       = capture_accum_desc.info.seq;
    out_shot.k         = capture_accum_desc.info.k;
    out_shot.shots     = capture_accum_desc.info.shots;
    out_shot.delay_min = opened_ref_q.delay_min;
    out_shot.delay_max = opened_ref_q.delay_max;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_prev_q <= '0;
    end else if (out_first) begin
      out_prev_q <= pred_of(out_shot);
    end
  end

  // Lane of the gate that closed last, which adds a cycle after its beats
  logic closed_extra_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_extra_q <= 1'b0;
    end else if (retire) begin
      closed_extra_q <= u_capture.u_stream.lane_q != '0;
    end
  end

  // Bus-cycle gate counts from the window position
  frame_count_t bus_count_window;
  logic [8:0] idle_closed;

  assign idle_closed = 9'(since_q) - 9'd1 + 9'(closed_extra_q);

  always_comb begin
    bus_count_window = COUNT_RESET;
    if (window && rel > REL_W'(BASELINE_CYCLES)
        && rel <= REL_W'(BASELINE_CYCLES + GATE_BEATS - 1)) begin
      bus_count_window.in_gate = 1'b1;
      bus_count_window.beats   = (GATE_BEAT_W + 1)'(rel - REL_W'(BASELINE_CYCLES));
      bus_count_window.idle    = '0;
    end else if (window && rel >= REL_W'(BASELINE_CYCLES + GATE_BEATS)) begin
      bus_count_window.beats = (GATE_BEAT_W + 1)'(GATE_BEATS);
      bus_count_window.idle  = IDLE_W'(rel - REL_W'(BASELINE_CYCLES + GATE_BEATS));
    end else begin
      bus_count_window.beats = opened_q ? (GATE_BEAT_W + 1)'(GATE_BEATS) : '0;
      if (closed_recent && idle_closed < 9'(IDLE_CAP)) begin
        bus_count_window.idle = IDLE_W'(idle_closed);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // verilog_format: off
  // Guarantees to the register unit and the accumulator
  localparam int GATE_SPACING_OK   = 0;
  localparam int GATE_END_SPACING  = 1;
  localparam int GATE_END_LATENCY_OK = 2;
  localparam int GATE_END_SHOT     = 3;
  localparam int RETIRE_OLDEST     = 4;
  localparam int QUEUE_DEPTH_OK    = 5;
  localparam int NOT_IDLE          = 6;
  localparam int STEP2_MARKED      = 7;
  localparam int DELAY_LIMITS      = 8;
  localparam int OUT_FRAME         = 9;
  localparam int OUT_SEQUENCE      = 10;
  localparam int OUT_SAMPLES       = 11;
  // Reference of accepted shots
  localparam int REF_COUNT         = 12;
  localparam int REF_ENTRY_A       = 13;
  localparam int REF_ENTRY_B       = 14;
  localparam int REF_S1            = 15;
  localparam int REF_CHAIN         = 16;
  localparam int REF_NEXT          = 17;
  localparam int REF_BOUND         = 18;
  localparam int SEQUENCE_DELAY    = 19;
  localparam int STAGE_DELAY       = 20;
  localparam int OPENED            = 21;
  localparam int GATE_END_PIPE     = 22;
  localparam int SINCE_END         = 23;
  localparam int FRAME_PIPE        = 24;
  localparam int FRAME_BUS         = 25;
  localparam int FRAME_COUNT       = 26;
  localparam int FRAME_DELAYED     = 27;
  localparam int STEP2_PIPE        = 28;
  // Queue shape
  localparam int SINCE_OK          = 29;
  localparam int SECOND_AFTER      = 30;
  localparam int COUNT_OK          = 31;
  localparam int ALLOC_PTR         = 32;
  localparam int ALLOC_FRONT       = 33;
  localparam int PLACED_FRONT      = 34;
  localparam int PLACE_PTR         = 35;
  localparam int PLACED_DECIDED    = 36;
  localparam int DECIDED_FRONT     = 37;
  localparam int ENGINE_ONE        = 38;
  localparam int ENGINE_SLOT       = 39;
  localparam int ENGINE_ENTRY      = 40;
  localparam int SEARCH_YOUNGEST   = 41;
  localparam int UNDECIDED         = 42;
  localparam int BUS_CYCLE         = 43;
  localparam int WINDOW_ENTRY      = 44;
  localparam int WINDOW_SINCE      = 45;
  // Previous gate limits
  localparam int PREV_PAIR         = 46;
  localparam int PREV_YOUNG        = 47;
  localparam int PREV_CLOSED       = 48;
  localparam int PREV_OLD          = 49;
  localparam int PREV_UNSEEN       = 50;
  localparam int PREV_RANGE        = 51;
  // T0 search and decisions
  localparam int SEARCH_END        = 52;
  localparam int SEARCH_MISSING    = 53;
  localparam int SEARCH_NEW        = 54;
  localparam int SEARCH_NEW_WINDOW = 55;
  localparam int DECIDED_SAMPLE    = 56;
  localparam int WAITING           = 57;
  localparam int ENGINE_DECIDED    = 58;
  // Binding and placement times
  localparam int READY_FRESH       = 59;
  localparam int READY_DEADLINE    = 60;
  localparam int BEHIND            = 61;
  localparam int ENGINE_FRESH      = 62;
  localparam int BEHIND_ENGINE     = 63;
  localparam int S1_BIND           = 64;
  localparam int S1_FRESH          = 65;
  localparam int S1_RANGE          = 66;
  localparam int S2_FRESH          = 67;
  localparam int S2_RANGE          = 68;
  localparam int S2_FIRST          = 69;
  localparam int S3_FIRST          = 70;
  localparam int S4_FIRST          = 71;
  localparam int PLACED_A          = 72;
  localparam int PLACED_B          = 73;
  localparam int PLACED_CLOSED     = 74;
  localparam int PROPERTIES        = 75;
  // verilog_format: on

  logic [PROPERTIES-1:0]              holds;

  // Bound delay in engine stages 1 to 3
  logic [           2:0]              stage_valid;
  logic [           2:0][DELAY_W-1:0] stage_delay;

  assign stage_valid = {s3_valid, s2_valid, s1_valid};
  assign stage_delay = {
    u_capture.u_place.s3_delay_q, u_capture.u_place.s2_delay_q, u_capture.u_place.s1_delay_q
  };

  always_comb begin
    holds = '1;

    // Gates open GATE_SPACING cycles or more after the previous one closed,
    // so their end-of-gate pulses are GATE_SPACING + GATE_BEATS - 1 apart
    holds[GATE_SPACING_OK] = !(gate_open && seen_q) || since_q >= SINCE_W'(GATE_SPACING);
    holds[GATE_END_SPACING] = !(capture_regs_gate_end && seen_end_q)
                            || since_end_q >= SINCE_W'(GATE_SPACING + GATE_BEATS - 1);

    // The end-of-gate pulse comes GATE_END_LATENCY cycles after the last bus
    // cycle of the gate and carries the shot of that gate
    holds[GATE_END_LATENCY_OK] = capture_regs_gate_end == retire_d[GATE_END_LATENCY-1];
    holds[GATE_END_SHOT] = !capture_regs_gate_end || capture_regs_shot.seq == retire_seq_d2_q;

    // Each accepted shot leaves the queue once, oldest first
    holds[RETIRE_OLDEST] = !retire || (ref_count_q != '0 && trig_a.seq == ref_head.seq);
    holds[QUEUE_DEPTH_OK] = ref_count_q <= ($clog2(REF_W) + 1)'(SHOT_QUEUE_DEPTH);

    // Never idle in the cycle after an accepted trigger
    holds[NOT_IDLE] = !alloc_s1 || !capture_regs_idle;

    // Commit step 2 in the first bus cycle of a marked shot's gate only
    holds[STEP2_MARKED] = capture_regs_commit_step2 == step2_due_q;

    // The bound delay lies within the shot's own limits
    holds[DELAY_LIMITS] = !s4_valid ||
        in_limits(u_capture.u_place.s4_delay_q, trig_p.delay_min, trig_p.delay_max);

    // Gate stream to the accumulator
    holds[OUT_FRAME] = frame_fits(frame_out, out_count_q);
    holds[OUT_SEQUENCE] = !out_first ||
        (in_sequence(out_shot, out_prev_q) && out_shot.seq == opened_ref_q.seq);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int position = 0; position < BEAT_SAMPLES; position++) begin
        if ($signed(
                capture_accum_beat.sample[channel][position]
            ) > SAMPLE_MAX || $signed(
                capture_accum_beat.sample[channel][position]
            ) < -SAMPLE_MAX) begin
          holds[OUT_SAMPLES] = 1'b0;
        end
      end
    end

    // Reference of accepted shots against the queue and the trigger stage
    holds[REF_COUNT] = ref_count_q == ($clog2(REF_W) + 1)'(count);
    holds[REF_ENTRY_A] = !alloc_a ||
        (ref_of(trig_a) == ref_head && in_sequence(ref_head, pred_head));
    holds[REF_ENTRY_B] = !alloc_b || (ref_of(trig_entry[other_ptr]) == ref_second && in_sequence(
                                      ref_second, pred_second) && pred_second == pred_of(ref_head));
    holds[REF_S1] = (!alloc_s1 ||
                     (ref_of(shot_s1) == ref_youngest && in_sequence(ref_youngest, pred_youngest) &&
                      (!alloc_a || pred_youngest == pred_of(ref_head)))) &&
        (ref_count_q == '0 || last_ref_q == pred_of(ref_youngest)) &&
        (!alloc_s1 || u_capture.u_trig.trigger_level_q[0]) &&
        (!capture_regs_commit_step1 || (alloc_s1 && shot_s1.marked));
    holds[REF_CHAIN] = alloc_a ? ((window && rel > REL_W'(BASELINE_CYCLES + OUT_LATENCY))
                                  ? out_prev_q == pred_of(ref_head) : out_prev_q == pred_head) :
        out_prev_q == (alloc_s1 ? pred_youngest : last_ref_q);
    holds[REF_NEXT] = u_capture.u_trig.k_q == '0
                    || (last_ref_q.valid && u_capture.u_trig.k_q == last_ref_q.k + 1'b1
                        && COUNT_W'(u_capture.u_trig.k_q) < last_ref_q.shots
                        && shots_of(next_copy.shots) == last_ref_q.shots &&
        next_copy.delay_min == last_ref_q.delay_min && next_copy.delay_max == last_ref_q.delay_max);
    holds[REF_BOUND] = (unbound_first < ref_count_q)
                     ? (bound_valid_q ? (ref_pred_q[ref_unbound].valid
                                         && ref_pred_q[ref_unbound].delay_min == bound_min_q
                                         && ref_pred_q[ref_unbound].delay_max == bound_max_q)
                        : !ref_pred_q[ref_unbound].valid)
                     : (bound_valid_q == last_ref_q.valid
                        && (!bound_valid_q || (last_ref_q.delay_min == bound_min_q
                                               && last_ref_q.delay_max == bound_max_q)));
    holds[SEQUENCE_DELAY] = !bound_valid_q ||
        in_limits(u_capture.u_place.sequence_delay_q, bound_min_q, bound_max_q);
    holds[STAGE_DELAY] = !busy || (bound_valid_q && bound_min_q == trig_p.delay_min
                                   && bound_max_q == trig_p.delay_max);
    for (int stage = 0; stage < 3; stage++) begin
      if (stage_valid[stage] && !in_limits(
              stage_delay[stage], trig_p.delay_min, trig_p.delay_max
          )) begin
        holds[STAGE_DELAY] = 1'b0;
      end
    end
    holds[OPENED] = (!(window && rel > REL_W'(BASELINE_CYCLES)) || opened_q)
                  && (!opened_q || (u_capture.u_stream.info_q.seq == opened_ref_q.seq
                                    && u_capture.u_stream.info_q.k == opened_ref_q.k
                                    && u_capture.u_stream.info_q.shots == opened_ref_q.shots))
                  && (!(window && rel > REL_W'(BASELINE_CYCLES)) || opened_ref_q == ref_head);
    holds[SINCE_END] = (seen_q || !seen_end_q)
                     && retire_d[0] == (seen_q && since_q == SINCE_W'(1))
                     && retire_d[1] == (seen_q && since_q == SINCE_W'(2))
                     && (!(closed_recent && since_q >= SINCE_W'(3))
                         || (seen_end_q && since_end_q == since_q - SINCE_W'(2)))
                     && (!(seen_q && !closed_recent) || (seen_end_q
                                                         && since_end_q >= SINCE_MAX - 2))
                     && (!(closed_recent && since_q < SINCE_W'(3) && seen_end_q)
                         || since_end_q >= SINCE_W'(GATE_SPACING + GATE_BEATS - 2)
                                           + since_q - SINCE_W'(1));
    holds[GATE_END_PIPE] = u_capture.u_stream.ctl_b1_q.tail == retire_d[0]
                         && u_capture.u_stream.gate_end_q == retire_d[1]
                         && (!retire_d[0] || u_capture.u_stream.info_q.seq == retire_seq_d1_q)
                         && (!retire_d[1] || u_capture.u_stream.info_q.seq == retire_seq_d2_q);
    holds[FRAME_PIPE] = u_capture.u_stream.ctl_b1_q.beat == frame_d[0].beat
                      && u_capture.u_stream.ctl_b1_q.beat_first == frame_d[0].first
                      && u_capture.u_stream.ctl_b1_q.beat_last == frame_d[0].last
                      && u_capture.u_stream.beat_d2_q == frame_d[1]
                      && u_capture.u_stream.beat_d3_q == frame_d[2]
                      && capture_accum_valid == frame_d[3].beat
                      && (!capture_accum_valid || (capture_accum_beat.first == frame_d[3].first
                                                   && capture_accum_beat.last == frame_d[3].last));
    holds[FRAME_BUS] = frame_bus.beat == ((window || u_capture.u_stream.window_start)
                                          && (window ? rel : '0) >= REL_W'(BASELINE_CYCLES)
                                          && (window ? rel : '0)
                                             <= REL_W'(BASELINE_CYCLES + GATE_BEATS - 1))
                     && frame_bus.first == (window && rel == REL_W'(BASELINE_CYCLES))
                     && frame_bus.last == (window
                                           && rel == REL_W'(BASELINE_CYCLES + GATE_BEATS - 1));
    holds[FRAME_COUNT] = bus_count_q == bus_count_window
                       && out_count_q == bus_count_d[OUT_LATENCY-1];
    holds[FRAME_DELAYED] = frame_fits(frame_bus, bus_count_q) &&
        bus_count_q == count_next(bus_count_d[0], frame_d[0]);
    for (int back = 0; back < OUT_LATENCY; back++) begin
      if (!frame_fits(frame_d[back], bus_count_d[back])) begin
        holds[FRAME_DELAYED] = 1'b0;
      end
      if (back > 0 && bus_count_d[back-1] != count_next(bus_count_d[back], frame_d[back])) begin
        holds[FRAME_DELAYED] = 1'b0;
      end
    end
    holds[STEP2_PIPE] = u_capture.u_stream.marked_q == (window && ref_head.marked) || !window;

    // Queue shape
    holds[SINCE_OK] = seen_q ? since_q != '0 : since_q == '0;
    holds[SECOND_AFTER] = !(alloc_b || (alloc_s1 && alloc_a)) || !closed_recent
                        || since_q >= SINCE_W'(2);
    holds[COUNT_OK] = count == OCCUPANCY_W'(n_alloc) + OCCUPANCY_W'(alloc_s1)
                    && count <= OCCUPANCY_W'(SHOT_QUEUE_DEPTH);
    holds[ALLOC_PTR] = alloc_ptr == stream_ptr + SLOT_W'(n_alloc == 2'd1);
    holds[ALLOC_FRONT] = !alloc_b || alloc_a;
    holds[PLACED_FRONT] = !placed_b || placed_a;
    holds[PLACE_PTR] = place_ptr == stream_ptr + SLOT_W'(n_placed == 2'd1);
    holds[PLACED_DECIDED] = (!placed_a || decided[stream_ptr]) && (!placed_b || decided[other_ptr]);
    holds[DECIDED_FRONT] = !(alloc_b && decided[other_ptr]) || decided[stream_ptr];
    holds[ENGINE_ONE] = 32'(s1_valid) + 32'(s2_valid) + 32'(s3_valid) + 32'(s4_valid) <= 1;
    holds[ENGINE_SLOT] = (!s1_valid || u_capture.u_place.s1_slot_q == place_ptr)
                       && (!s2_valid || u_capture.u_place.s2_slot_q == place_ptr)
                       && (!s3_valid || u_capture.u_place.s3_slot_q == place_ptr)
                       && (!s4_valid || u_capture.u_place.s4_slot_q == place_ptr);
    holds[ENGINE_ENTRY] = !busy || ready_p;
    holds[SEARCH_YOUNGEST] = !search_open || (search_slot == alloc_ptr - SLOT_W'(1)
                                              && allocated[search_slot]
                                              && !decided[search_slot]);
    holds[UNDECIDED] = (!(alloc_a && !decided[stream_ptr])
                        || (search_open && search_slot == stream_ptr))
                     && (!(alloc_b && !decided[other_ptr])
                         || (search_open && search_slot == other_ptr));
    holds[BUS_CYCLE] = bus == now - CYCLE_W'(1);
    holds[WINDOW_ENTRY] = !window || (placed_a && u_capture.u_stream.lane_q == place_a.lane
                                      && rel >= REL_W'(1)
                                      && rel <= u_capture.u_stream.rel_last
                                      && now == place_a.base_cycle + CYCLE_W'(rel));
    holds[WINDOW_SINCE] = !(window && closed_recent)
                        || since_q >= SINCE_W'(GATE_SPACING - BASELINE_CYCLES) + SINCE_W'(rel);

    // Previous gate limits
    holds[PREV_PAIR] = !live || prev_next - prev_tracked == CYCLE_W'(GATE_SPACING - TRACK_LATENCY);
    holds[PREV_YOUNG] = !young_valid ||
        (live && prev_next == gate_last(young_base, young_lane) + CYCLE_W'(GATE_SPACING));
    holds[PREV_CLOSED] = young_valid || !closed_recent
                       || (live && prev_next == closed_last + CYCLE_W'(GATE_SPACING));
    holds[PREV_OLD] = young_valid || closed_recent || !live ||
        in_span(now, prev_next, GATE_SPACING - 1, 2 ** 18);
    holds[PREV_UNSEEN] = seen_q || young_valid || !live;
    holds[PREV_RANGE] = !live || in_span(prev_next, now, -(2 ** 18), PREV_AHEAD);

    // T0 search and decisions
    holds[SEARCH_END] = !search_open ||
        (in_span(u_capture.u_t0.search_end_q, bus, 0, WINDOW_MAX) &&
         in_span(u_capture.u_t0.search_end_q, u_capture.u_t0.search_start_q, 0, 2 ** T0_WIN_W - 1));
    holds[SEARCH_MISSING] = !search_open || (in_span(
      sample_cycle(u_capture.u_t0.search_missing_q), bus, -WINDOW_MAX, OFFSET_MAX
    ) && in_span(
      sample_cycle(
        u_capture.u_t0.search_missing_q
      ),
      u_capture.u_t0.search_end_q,
      -WINDOW_MAX,
      OFFSET_MAX
    ));
    holds[SEARCH_NEW] = !alloc_s1 || search_s1.trig_cycle == bus;
    holds[SEARCH_NEW_WINDOW] = !alloc_s1
                             || (search_s1.win_last >= WIN_LAST_W'(search_s1.win_start)
                                 && search_s1.win_last - WIN_LAST_W'(search_s1.win_start)
                                    < WIN_LAST_W'(2 ** T0_WIN_W));
    for (int slot = 0; slot < 2; slot++) begin
      if (allocated[slot] && decided[slot] && !placed[slot] && !in_span(
              sample_cycle(t0_entry[slot].sample), t0_entry[slot].cycle, -WINDOW_MAX, OFFSET_MAX
          )) begin
        holds[DECIDED_SAMPLE] = 1'b0;
      end
      if (waiting[slot] && !in_span(now, t0_entry[slot].cycle, 1, WAIT_MAX)) begin
        holds[WAITING] = 1'b0;
      end
    end
    holds[ENGINE_DECIDED] = !busy || in_span(now, t0_p.cycle, 1, WAIT_MAX + int'(engine_stage));

    // A shot ready to bind binds by its deadline, from a fresh decision
    // unless the previous gate limit lies well ahead
    holds[READY_FRESH] = !(ready_p && !busy) || in_span(now, t0_p.cycle, 1, 2) ||
        (live && in_span(prev_next, now, 21, PREV_AHEAD));
    holds[READY_DEADLINE] = !(ready_p && !busy && track_wait && !track_due) ||
        in_span(prev_tracked, t0_p.cycle, 0, WAIT_MAX - 2);
    holds[BEHIND] = !(ready_n && !placed_a && allocated[place_ptr]) ||
        (not_before(t0_n.cycle, t0_p.cycle) &&
         (!closed_recent || not_before(t0_n.cycle, closed_last + CYCLE_W'(1))) &&
         (in_span(now, t0_n.cycle, 1, 2 + int'(engine_stage)) ||
          (closed_recent && since_q <= SINCE_W'(GATE_SPACING - 20 + int'(engine_stage)))));
    holds[ENGINE_FRESH] = !busy || in_span(now, t0_p.cycle, 1, 2 + int'(engine_stage)) ||
        (live && in_span(prev_next, now, 21 - int'(engine_stage), PREV_AHEAD));
    holds[BEHIND_ENGINE] = !(s4_valid && ready_n) ||
        in_span(prev_tracked, t0_n.cycle, 0, WAIT_MAX - 2);
    holds[S1_BIND] = !s1_valid || (s1_sample == t0_p.sample
                                   && (s1_bind == t0_p.cycle
                                       || (live && s1_bind == prev_tracked
                                           && !not_before(t0_p.cycle, prev_tracked))));
    holds[S1_FRESH] = !s1_valid || in_span(now, s1_bind, 1, 3) ||
        (live && in_span(prev_next, now, 20, PREV_AHEAD));
    holds[S1_RANGE] = !s1_valid ||
        (in_span(now, s1_bind, 1, WAIT_MAX + 1) &&
         in_span(sample_cycle(s1_sample), now, -WAIT_MAX - WINDOW_MAX - 8, OFFSET_MAX));
    holds[S2_FRESH] = !s2_valid || in_span(s2_bind_gate, now, 20, 22) ||
        (live && in_span(prev_next, now, 19, PREV_AHEAD));
    holds[S2_RANGE] = !s2_valid || (in_span(s2_bind_gate, now, -WAIT_MAX, 24) && in_span(
                                    s2_nominal, now, -WAIT_MAX - WINDOW_MAX - 8, NOMINAL_AHEAD));
    holds[S2_FIRST] = !s2_valid || first_in_order(s2_first, 19);
    holds[S3_FIRST] = !s3_valid || first_in_order(s3_first, 18);
    holds[S4_FIRST] = !s4_valid || first_in_order(gate_first(s4_base), BASELINE_CYCLES + 1);
    holds[PLACED_A] = !placed_a || window || in_span(place_a.base_cycle, now, 0, NOMINAL_AHEAD);
    holds[PLACED_B] = !placed_b || in_span(
      gate_first(
        place_b.base_cycle
      ),
      last_a + CYCLE_W'(GATE_SPACING),
      0,
      NOMINAL_AHEAD - GATE_SPACING
    );
    holds[PLACED_CLOSED] = !placed_a || !closed_recent || in_span(
      gate_first(
        place_a.base_cycle
      ),
      closed_last + CYCLE_W'(GATE_SPACING),
      0,
      NOMINAL_AHEAD + 2 ** SINCE_W
    );
  end

  // --------------------------------------------------------------------------
  // Checks of this task
  // --------------------------------------------------------------------------

  logic [PROPERTIES-1:0] held_q;
  logic                  held_valid_q;

  always_ff @(posedge clk) begin
    held_q       <= holds;
    held_valid_q <= started && rst_n;
  end

  always_comb begin
    if (started && rst_n) begin
      if (held_valid_q) begin
        assume (held_q == '1);
      end
      for (int index = FIRST; index < FIRST + COUNT; index++) begin
        assert (holds[index]);
      end
    end
  end

endmodule
