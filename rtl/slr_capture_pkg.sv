// ============================================================================
// slr_capture_pkg.sv : capture unit times, queue entries and write ports
// ============================================================================

package slr_capture_pkg;

  import slr_pkg::*;

  // --------------------------------------------------------------------------
  // Time
  // --------------------------------------------------------------------------

  // Cycle times are compared modulo 2^CYCLE_W. Every time compared against
  // another lies within 2^17 cycles of it, and the references kept between
  // shots age out after AGE_LIMIT cycles, so the wrap never gives a wrong order.
  localparam int unsigned CYCLE_W = 20;
  localparam int unsigned STIME_W = CYCLE_W + 2;
  localparam int unsigned AGE_LIMIT = 2 ** (CYCLE_W - 2);

  localparam int unsigned LANE_SEL_W = $clog2(BEAT_SAMPLES);
  localparam int unsigned BASELINE_CYCLES = BASELINE_SAMPLES / BEAT_SAMPLES;
  localparam int unsigned REL_W = $clog2(BASELINE_CYCLES + GATE_BEATS + 1);
  localparam int unsigned SLOT_W = $clog2(SHOT_QUEUE_DEPTH);
  localparam int unsigned OCCUPANCY_W = $clog2(SHOT_QUEUE_DEPTH + 1);
  localparam int unsigned WIN_LAST_W = T0_WIN_W + 1;

  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [STIME_W-1:0] stime_t;

  // --------------------------------------------------------------------------
  // Shot fields
  // --------------------------------------------------------------------------

  // Taken at the trigger
  typedef struct packed {
    logic [GEN_W-1:0]    gen;
    logic [CHANNELS-1:0] ch_enable;
    logic [COUNT_W-1:0]  shots;
    logic [DELAY_W-1:0]  gate_delay;
    logic [DELAY_W-1:0]  delay_min;
    logic [DELAY_W-1:0]  delay_max;
    logic                track_enable;
    logic                marked;
    logic [SEQ_W-1:0]    seq;
    logic [TOD_W-1:0]    tod;
    logic [K_W-1:0]      k;
    logic                trig_skew;
  } shot_trig_t;

  // T0 search settings of the newest shot
  typedef struct packed {
    cycle_t                trig_cycle;
    logic [T0_WIN_W-1:0]   win_start;
    logic [WIN_LAST_W-1:0] win_last;
    logic [SAMPLE_W-1:0]   threshold;
    logic [DELAY_W-1:0]    nominal;
  } t0_search_t;

  typedef struct packed {
    logic missing;
    stime_t sample;
    cycle_t cycle;
  } t0_decision_t;

  typedef struct packed {
    cycle_t                base_cycle;
    logic [LANE_SEL_W-1:0] lane;
    logic [DELAY_W-1:0]    delay;
    logic [DELAY_W-1:0]    bound_delay;
    logic                  deferred;
  } gate_place_t;

  typedef struct packed {
    logic              allocated;
    logic              decided;
    logic              placed;
    shot_trig_t        trig;
    t0_decision_t      t0;
    logic [FRAC_W-1:0] t0_frac;
    gate_place_t       place;
  } shot_entry_t;

  // --------------------------------------------------------------------------
  // Queue write ports
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    t0_decision_t      decision;
  } t0_write_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [FRAC_W-1:0] frac;
  } frac_write_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    gate_place_t       place;
  } place_write_t;

endpackage
