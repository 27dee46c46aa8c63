// ============================================================================
// slr_capture_place.sv : gate delay binding and placement with deferral
// ============================================================================

module slr_capture_place
  import slr_pkg::*;
  import slr_capture_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  cycle_t                    now,
    input  track_t                    range_capture_track,
    input  logic         [SLOT_W-1:0] queue_place_slot,
    input  shot_entry_t               queue_place_entry,
    output place_write_t              place_queue_write,
    output logic                      place_event_deferred
);

  localparam int unsigned DELAY_SUM_W = STIME_W + 1;

  localparam cycle_t BIND_TO_GATE = CYCLE_W'(BASELINE_CYCLES + PLACE_LEAD);
  localparam cycle_t FIRST_TO_BASE = CYCLE_W'(BASELINE_CYCLES);
  localparam cycle_t FIRST_TO_TRACKED = CYCLE_W'(GATE_BEATS - 1 + TRACK_LATENCY);
  localparam cycle_t FIRST_TO_NEXT = CYCLE_W'(GATE_BEATS - 1 + GATE_SPACING);

  // a is at or after b, modulo the cycle count
  function automatic logic not_before(input cycle_t a, input cycle_t b);
    cycle_t difference;
    difference = a - b;
    not_before = !difference[CYCLE_W-1];
  endfunction

  // Latest of a, b and c, with c taking part only when valid
  function automatic cycle_t latest(input cycle_t a, input cycle_t b, input cycle_t c,
                                    input logic c_valid);
    logic a_wins;
    logic b_wins;
    a_wins = not_before(a, b) && (!c_valid || not_before(a, c));
    b_wins = !a_wins && (!c_valid || not_before(b, c));
    if (a_wins) begin
      latest = a;
    end else if (b_wins) begin
      latest = b;
    end else begin
      latest = c;
    end
  endfunction

  function automatic logic [DELAY_W-1:0] clamp_delay(input logic [DELAY_W-1:0] source,
                                                     input logic [DELAY_W-1:0] low,
                                                     input logic [DELAY_W-1:0] high);
    if (source < low) begin
      clamp_delay = low;
    end else if (source > high) begin
      clamp_delay = high;
    end else begin
      clamp_delay = source;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Tracker value
  // --------------------------------------------------------------------------

  logic               track_held_q;
  logic [DELAY_W-1:0] track_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_held_q  <= 1'b0;
      track_delay_q <= '0;
    end else if (range_capture_track.valid) begin
      track_held_q  <= range_capture_track.hold;
      track_delay_q <= range_capture_track.delay;
    end
  end

  // --------------------------------------------------------------------------
  // Previous shot
  // --------------------------------------------------------------------------

  // Gate times of the previous shot. They are dropped once AGE_LIMIT cycles
  // old, long after they can constrain a shot, so that a modular compare
  // never sees a time from a wrapped count.
  cycle_t                    gate_prev_tracked_q;
  cycle_t                    gate_prev_next_q;
  logic                      gate_prev_live_q;
  logic        [DELAY_W-1:0] sequence_delay_q;

  // --------------------------------------------------------------------------
  // Stage 1: bind the delay
  // --------------------------------------------------------------------------

  logic                      s1_valid_q;
  logic                      s2_valid_q;
  logic                      s3_valid_q;
  logic                      s4_valid_q;
  logic                      busy;

  // The engine reads only the trigger and T0 fields of its entry
  /* verilator lint_off UNUSEDSIGNAL */
  shot_entry_t               entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      entry_ready;
  logic                      sequence_start;
  logic                      track_wait;
  cycle_t                    track_since;
  logic                      track_due;
  logic                      bind_start;
  logic        [DELAY_W-1:0] delay_source;
  logic        [DELAY_W-1:0] delay_bound;
  logic        [DELAY_W-1:0] delay_s1;
  logic                      track_binds;
  cycle_t                    bind_s1;

  assign busy = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q;
  assign entry = queue_place_entry;
  assign entry_ready = entry.allocated && entry.decided && !entry.placed;
  assign sequence_start = (entry.trig.k == '0);

  // A tracked sequence start binds no earlier than the previous gate's
  // tracker result, which the held value has taken by the cycle after
  assign track_wait = entry.trig.track_enable && sequence_start && gate_prev_live_q;
  assign track_since = now - gate_prev_tracked_q;
  assign track_due = !track_since[CYCLE_W-1] && (track_since != '0);
  assign bind_start = entry_ready && !busy && (!track_wait || track_due);

  assign delay_source = (entry.trig.track_enable && track_held_q) ? track_delay_q
                                                                  : entry.trig.gate_delay;
  assign delay_bound = clamp_delay(delay_source, entry.trig.delay_min, entry.trig.delay_max);
  assign delay_s1 = sequence_start ? delay_bound : sequence_delay_q;

  // The previous binding cycle takes no part: the previous gate's end plus
  // GATE_SPACING bounds the first cycle later than it plus BIND_TO_GATE.
  assign track_binds = track_wait && !not_before(entry.t0.cycle, gate_prev_tracked_q);
  assign bind_s1 = track_binds ? gate_prev_tracked_q : entry.t0.cycle;

  // --------------------------------------------------------------------------
  // Pipeline registers
  // --------------------------------------------------------------------------

  logic   [    SLOT_W-1:0] s1_slot_q;
  logic   [   DELAY_W-1:0] s1_delay_q;
  cycle_t                  s1_bind_q;
  stime_t                  s1_t0_sample_q;

  logic   [    SLOT_W-1:0] s2_slot_q;
  logic   [   DELAY_W-1:0] s2_delay_q;
  stime_t                  s2_nominal_q;
  cycle_t                  s2_bind_gate_q;

  logic   [    SLOT_W-1:0] s3_slot_q;
  logic   [   DELAY_W-1:0] s3_delay_q;
  cycle_t                  s3_nominal_cycle_q;
  logic   [LANE_SEL_W-1:0] s3_lane_q;
  cycle_t                  s3_first_q;

  logic   [    SLOT_W-1:0] s4_slot_q;
  logic   [   DELAY_W-1:0] s4_delay_q;
  logic   [LANE_SEL_W-1:0] s4_lane_q;
  cycle_t                  s4_base_q;
  cycle_t                  s4_defer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= bind_start;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  // Stage 1 to 2: nominal first sample and earliest first cycle after binding
  always_ff @(posedge clk) begin
    if (bind_start) begin
      s1_slot_q      <= queue_place_slot;
      s1_delay_q     <= delay_s1;
      s1_bind_q      <= bind_s1;
      s1_t0_sample_q <= entry.t0.sample;
    end
    if (s1_valid_q) begin
      s2_slot_q      <= s1_slot_q;
      s2_delay_q     <= s1_delay_q;
      s2_nominal_q   <= s1_t0_sample_q + STIME_W'(s1_delay_q);
      s2_bind_gate_q <= s1_bind_q + BIND_TO_GATE;
    end
  end

  // Stage 3: first bus cycle of the gate, the latest of the three limits
  cycle_t s2_nominal_cycle;
  cycle_t s2_first;

  assign s2_nominal_cycle = s2_nominal_q[STIME_W-1:LANE_SEL_W];
  assign s2_first = latest(s2_nominal_cycle, s2_bind_gate_q, gate_prev_next_q, gate_prev_live_q);

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_slot_q          <= s2_slot_q;
      s3_delay_q         <= s2_delay_q;
      s3_nominal_cycle_q <= s2_nominal_cycle;
      s3_lane_q          <= s2_nominal_q[LANE_SEL_W-1:0];
      s3_first_q         <= s2_first;
    end
  end

  // Stage 4: baseline start, deferral and the limits for the next shot
  cycle_t s3_end_extra;

  assign s3_end_extra = CYCLE_W'(s3_lane_q != '0);

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_slot_q  <= s3_slot_q;
      s4_delay_q <= s3_delay_q;
      s4_lane_q  <= s3_lane_q;
      s4_base_q  <= s3_first_q - FIRST_TO_BASE;
      s4_defer_q <= s3_first_q - s3_nominal_cycle_q;
    end
  end

  // --------------------------------------------------------------------------
  // Previous shot update
  // --------------------------------------------------------------------------

  cycle_t gate_prev_age;

  assign gate_prev_age = now - gate_prev_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_prev_tracked_q <= '0;
      gate_prev_next_q    <= '0;
      gate_prev_live_q    <= 1'b0;
      sequence_delay_q    <= '0;
    end else begin
      if (bind_start && sequence_start) begin
        sequence_delay_q <= delay_bound;
      end
      if (s3_valid_q) begin
        gate_prev_tracked_q <= s3_first_q + FIRST_TO_TRACKED + s3_end_extra;
        gate_prev_next_q    <= s3_first_q + FIRST_TO_NEXT + s3_end_extra;
        gate_prev_live_q    <= 1'b1;
      end else if (gate_prev_age == CYCLE_W'(AGE_LIMIT)) begin
        gate_prev_live_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: placed delay and queue write
  // --------------------------------------------------------------------------

  logic [DELAY_SUM_W-1:0] delay_sum;
  logic [    DELAY_W-1:0] delay_placed;
  logic                   deferred;

  assign delay_sum = DELAY_SUM_W'(s4_delay_q) + DELAY_SUM_W'({s4_defer_q, LANE_SEL_W'(0)});
  assign delay_placed = (|delay_sum[DELAY_SUM_W-1:DELAY_W]) ? '1 : delay_sum[DELAY_W-1:0];
  assign deferred = (s4_defer_q != '0);

  always_comb begin
    place_queue_write.valid             = s4_valid_q;
    place_queue_write.slot              = s4_slot_q;
    place_queue_write.place.base_cycle  = s4_base_q;
    place_queue_write.place.lane        = s4_lane_q;
    place_queue_write.place.delay       = delay_placed;
    place_queue_write.place.bound_delay = s4_delay_q;
    place_queue_write.place.deferred    = deferred;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_event_deferred <= 1'b0;
    end else begin
      place_event_deferred <= s4_valid_q && deferred;
    end
  end

endmodule
