// ============================================================================
// slr_capture_t0.sv : T0 crossing search and interpolated fraction
// ============================================================================

module slr_capture_t0
  import slr_pkg::*;
  import slr_capture_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  cycle_t                                        now,
    input  logic         [BEAT_SAMPLES-1:0][SAMPLE_W-1:0] t0_data,
    input  logic                                          t0_valid,
    input  logic                                          trig_t0_open_s1,
    input  t0_search_t                                    trig_t0_search_s1,
    input  logic         [      SLOT_W-1:0]               queue_t0_slot,
    output logic                                          t0_queue_first_decided,
    output t0_decision_t                                  t0_queue_first,
    output t0_write_t                                     t0_queue_decide,
    output frac_write_t                                   t0_queue_frac,
    output logic                                          t0_event_missing
);

  localparam int unsigned DIVIDEND_W = SAMPLE_W + FRAC_W;

  typedef struct packed {
    logic [SAMPLE_W-1:0] numerator;
    logic [SAMPLE_W-1:0] denominator;
    logic [SLOT_W-1:0]   slot;
  } div_req_t;

  // Lanes of a beat where the stream steps from below h to h or above.
  // Entry 0 of the sample vector is the last sample of the previous cycle.
  function automatic logic [BEAT_SAMPLES-1:0] crossing(
      input logic [BEAT_SAMPLES:0][SAMPLE_W-1:0] value, input logic [SAMPLE_W-1:0] threshold);
    for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
      crossing[lane] = (value[lane+1] >= threshold) && (value[lane] < threshold);
    end
  endfunction

  function automatic logic [LANE_SEL_W-1:0] first_lane(input logic [BEAT_SAMPLES-1:0] hits);
    first_lane = '0;
    for (int lane = BEAT_SAMPLES - 1; lane >= 0; lane--) begin
      if (hits[lane]) begin
        first_lane = LANE_SEL_W'(lane);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Search state
  // --------------------------------------------------------------------------

  logic                                    search_open_q;
  logic   [      SLOT_W-1:0]               search_slot_q;
  logic   [    SAMPLE_W-1:0]               search_threshold_q;
  cycle_t                                  search_start_q;
  cycle_t                                  search_end_q;
  stime_t                                  search_missing_q;

  // --------------------------------------------------------------------------
  // T0 stream register
  // --------------------------------------------------------------------------

  logic   [BEAT_SAMPLES-1:0][SAMPLE_W-1:0] t0_sample_q;
  logic   [    SAMPLE_W-1:0]               t0_prev_q;
  logic   [  BEAT_SAMPLES:0][SAMPLE_W-1:0] sample_vector;
  cycle_t                                  bus_cycle_q;

  // The samples are examined a cycle after their bus cycle, which is kept
  // beside them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t0_sample_q <= '0;
      t0_prev_q   <= '0;
      bus_cycle_q <= '1;
    end else begin
      t0_sample_q <= t0_valid ? t0_data : '0;
      t0_prev_q   <= t0_sample_q[BEAT_SAMPLES-1];
      bus_cycle_q <= now;
    end
  end

  assign sample_vector = {t0_sample_q, t0_prev_q};

  // --------------------------------------------------------------------------
  // Lane differences
  // --------------------------------------------------------------------------

  logic [BEAT_SAMPLES-1:0][SAMPLE_W-1:0] step_rise;
  logic [BEAT_SAMPLES-1:0][SAMPLE_W-1:0] open_excess;
  logic [BEAT_SAMPLES-1:0][SAMPLE_W-1:0] new_excess;

  always_comb begin
    for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
      step_rise[lane]   = sample_vector[lane+1] - sample_vector[lane];
      open_excess[lane] = sample_vector[lane+1] - search_threshold_q;
      new_excess[lane]  = sample_vector[lane+1] - trig_t0_search_s1.threshold;
    end
  end

  // --------------------------------------------------------------------------
  // Open search
  // --------------------------------------------------------------------------

  cycle_t                    open_since_start;
  logic                      open_in_window;
  logic   [BEAT_SAMPLES-1:0] open_hits;
  logic   [  LANE_SEL_W-1:0] open_lane;
  logic                      open_found;
  logic                      open_decided;

  assign open_since_start = bus_cycle_q - search_start_q;
  assign open_in_window = search_open_q && !open_since_start[CYCLE_W-1];
  assign open_hits = crossing(sample_vector, search_threshold_q);
  assign open_lane = first_lane(open_hits);
  assign open_found = open_in_window && |open_hits;

  // A new accepted trigger ends the open search after its own cycle is examined
  assign open_decided = search_open_q
                      && (open_found || (open_in_window && bus_cycle_q == search_end_q)
                          || trig_t0_open_s1);

  always_comb begin
    t0_queue_decide.valid            = open_decided;
    t0_queue_decide.slot             = search_slot_q;
    t0_queue_decide.decision.missing = !open_found;
    t0_queue_decide.decision.sample  = open_found ? {bus_cycle_q, open_lane} : search_missing_q;
    t0_queue_decide.decision.cycle   = bus_cycle_q;
  end

  // --------------------------------------------------------------------------
  // Search of the newest shot
  // --------------------------------------------------------------------------

  // With a window start of 0 the trigger cycle itself is in the window, so
  // the new shot is examined here, beside the search it ends.
  logic                      new_in_window;
  logic   [BEAT_SAMPLES-1:0] new_hits;
  logic   [  LANE_SEL_W-1:0] new_lane;
  logic                      new_found;
  logic                      new_decided;
  stime_t                    new_missing_sample;
  cycle_t                    new_start;
  cycle_t                    new_end;

  assign new_in_window = trig_t0_open_s1 && (trig_t0_search_s1.win_start == '0);
  assign new_hits = crossing(sample_vector, trig_t0_search_s1.threshold);
  assign new_lane = first_lane(new_hits);
  assign new_found = new_in_window && |new_hits;
  assign new_decided = new_found || (new_in_window && trig_t0_search_s1.win_last == '0);
  assign new_missing_sample = {trig_t0_search_s1.trig_cycle, LANE_SEL_W'(0)}
                            + STIME_W'(trig_t0_search_s1.nominal);
  assign new_start = trig_t0_search_s1.trig_cycle + CYCLE_W'(trig_t0_search_s1.win_start);
  assign new_end = trig_t0_search_s1.trig_cycle + CYCLE_W'(trig_t0_search_s1.win_last);

  always_comb begin
    t0_queue_first_decided = new_decided;
    t0_queue_first.missing = !new_found;
    t0_queue_first.sample  = new_found ? {bus_cycle_q, new_lane} : new_missing_sample;
    t0_queue_first.cycle   = bus_cycle_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_open_q <= 1'b0;
    end else if (trig_t0_open_s1) begin
      search_open_q <= !new_decided;
    end else if (open_decided) begin
      search_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (trig_t0_open_s1) begin
      search_slot_q      <= queue_t0_slot;
      search_threshold_q <= trig_t0_search_s1.threshold;
      search_start_q     <= new_start;
      search_end_q       <= new_end;
      search_missing_q   <= new_missing_sample;
    end
  end

  // --------------------------------------------------------------------------
  // Fraction divider
  // --------------------------------------------------------------------------

  // Both searches can find a crossing in one cycle. The newer one then waits
  // a cycle in the skid register, which is always free again by the next
  // trigger because triggers are at least two cycles apart.
  logic     div_req_valid_q;
  div_req_t div_req_q;
  logic     div_skid_valid_q;
  div_req_t div_skid_q;
  div_req_t open_req;
  div_req_t new_req;

  assign open_req = '{
          numerator: open_excess[open_lane],
          denominator: step_rise[open_lane],
          slot: search_slot_q
      };
  assign new_req = '{
          numerator: new_excess[new_lane],
          denominator: step_rise[new_lane],
          slot: queue_t0_slot
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_req_valid_q  <= 1'b0;
      div_skid_valid_q <= 1'b0;
    end else begin
      div_req_valid_q  <= div_skid_valid_q || open_found || new_found;
      div_skid_valid_q <= open_found && new_found;
    end
  end

  always_ff @(posedge clk) begin
    if (div_skid_valid_q) begin
      div_req_q <= div_skid_q;
    end else if (open_found) begin
      div_req_q <= open_req;
    end else if (new_found) begin
      div_req_q <= new_req;
    end
    if (open_found && new_found) begin
      div_skid_q <= new_req;
    end
  end

  logic              div_out_valid;
  logic [FRAC_W-1:0] div_out_quotient;
  logic [SLOT_W-1:0] div_out_slot;

  slr_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (SAMPLE_W),
      .QUOTIENT_W(FRAC_W),
      .TAG_W     (SLOT_W)
  ) u_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (div_req_valid_q),
      .in_dividend ({div_req_q.numerator, FRAC_W'(0)}),
      .in_divisor  (div_req_q.denominator),
      .in_tag      (div_req_q.slot),
      .out_valid   (div_out_valid),
      .out_quotient(div_out_quotient),
      .out_tag     (div_out_slot)
  );

  assign t0_queue_frac = '{valid: div_out_valid, slot: div_out_slot, frac: div_out_quotient};

  // --------------------------------------------------------------------------
  // Missing T0 events
  // --------------------------------------------------------------------------

  // Two searches can be decided missing in one cycle, so the newer one is
  // reported a cycle later. No missing decision can fall in that cycle.
  logic missing_open_q;
  logic missing_new_q;
  logic missing_new_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missing_open_q     <= 1'b0;
      missing_new_q      <= 1'b0;
      missing_new_late_q <= 1'b0;
    end else begin
      missing_open_q     <= open_decided && !open_found;
      missing_new_q      <= trig_t0_open_s1 && new_decided && !new_found;
      missing_new_late_q <= missing_new_q;
    end
  end

  assign t0_event_missing = missing_open_q || missing_new_late_q;

endmodule
