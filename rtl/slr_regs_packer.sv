// ============================================================================
// slr_regs_packer.sv : record packer, slot timer and output queue
// ============================================================================

module slr_regs_packer
  import slr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shot and results
    input logic           capture_regs_gate_end,
    input shot_info_t     capture_regs_shot,
    input logic           capture_regs_overrun,
    input logic           accum_regs_valid,
    input acc_result_t    accum_regs_result,
    input logic           surf_regs_valid,
    input surf_result_t   surf_regs_result,
    input logic           bottom_regs_valid,
    input bottom_result_t bottom_regs_result,
    input logic           range_regs_valid,
    input range_result_t  range_regs_result,

    // Record stream
    output logic                m_rec_tvalid,
    input  logic                m_rec_tready,
    output logic [RECORD_W-1:0] m_rec_tdata,
    output logic                m_rec_tlast,

    // Status and counter events
    output logic packer_map_busy,
    output logic packer_counters_record,
    output logic packer_counters_dropped,
    output logic packer_counters_nav_stale,
    output logic packer_counters_saturated
);

  // --------------------------------------------------------------------------
  // Timing
  // --------------------------------------------------------------------------

  // The end-of-gate pulse is in cycle E + GATE_END_LATENCY and the record is
  // pushed at edge E + SLOT_CYCLES - 1, so the timer waits SLOT_WAIT cycles
  // after the first pending cycle.
  localparam int unsigned SLOT_WAIT = SLOT_CYCLES - GATE_END_LATENCY - 2;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOT_WAIT + 1);

  // An overrun trigger in bus cycle c pulses in cycle c + 1 and must reach
  // the lost count at edge c + 6, so it counts toward the first record pushed
  // at edge c + 7 or later (slot c + 8 or later).
  localparam int unsigned OVERRUN_DELAY = 5;

  localparam int unsigned AMP_W = 16;
  localparam int unsigned RANGE_W = 24;
  localparam logic [LOST_W-1:0] LOST_MAX = '1;

  // --------------------------------------------------------------------------
  // Slot timer
  // --------------------------------------------------------------------------

  logic                    slot_pending_q;
  logic [SLOT_COUNT_W-1:0] slot_count_q;
  logic                    slot_due;
  logic                    queue_full;
  logic                    queue_empty;
  logic                    record_push;
  logic                    record_drop;

  assign slot_due    = slot_pending_q && slot_count_q == '0;
  assign record_push = slot_due && !queue_full;
  assign record_drop = slot_due && queue_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pending_q <= 1'b0;
    end else if (capture_regs_gate_end || slot_due) begin
      slot_pending_q <= capture_regs_gate_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
    end else if (capture_regs_gate_end || (slot_pending_q && !slot_due)) begin
      slot_count_q <= capture_regs_gate_end ? SLOT_COUNT_W'(SLOT_WAIT) : slot_count_q - 1'b1;
    end
  end

  assign packer_map_busy = capture_regs_gate_end || slot_pending_q;

  // --------------------------------------------------------------------------
  // Shot fields
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [TOD_W-1:0] tod;
    logic [K_W-1:0]   k;
    logic [GEN_W-1:0] gen;
    logic             t0_missing;
    logic             deferred;
    logic             trig_skew;
    logic             sample_invalid;
  } shot_fields_t;

  shot_fields_t shot_q;

  always_ff @(posedge clk) begin
    if (capture_regs_gate_end) begin
      shot_q.seq            <= capture_regs_shot.seq;
      shot_q.tod            <= capture_regs_shot.tod;
      shot_q.k              <= capture_regs_shot.k;
      shot_q.gen            <= capture_regs_shot.gen;
      shot_q.t0_missing     <= capture_regs_shot.t0_missing;
      shot_q.deferred       <= capture_regs_shot.deferred;
      shot_q.trig_skew      <= capture_regs_shot.trig_skew;
      shot_q.sample_invalid <= capture_regs_shot.sample_invalid;
    end
  end

  // --------------------------------------------------------------------------
  // Accumulator fields
  // --------------------------------------------------------------------------

  // The accumulator result comes a few cycles after the end of the gate and
  // well before the surface result, which it ranges
  typedef struct packed {
    logic               final_shot;
    logic               saturated;
    logic [COUNT_W-1:0] count;
  } acc_fields_t;

  acc_fields_t                      acc_q;
  logic        [DELAY_W+FRAC_W-1:0] range_base_q;

  always_ff @(posedge clk) begin
    if (capture_regs_gate_end || accum_regs_valid) begin
      acc_q.final_shot <= capture_regs_gate_end ? 1'b0 : accum_regs_result.final_shot;
      acc_q.saturated  <= capture_regs_gate_end ? 1'b0 : accum_regs_result.saturated;
      acc_q.count      <= capture_regs_gate_end ? '0 : accum_regs_result.count;
    end
  end

  // 256 x delay + t0_frac is the two fields side by side
  always_ff @(posedge clk) begin
    if (accum_regs_valid) begin
      range_base_q <= {accum_regs_result.delay, accum_regs_result.t0_frac};
    end
  end

  // --------------------------------------------------------------------------
  // Surface fields
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic               found;
    logic               nir;
    logic               clipped;
    logic               edge_hit;
    logic [RANGE_W-1:0] range;
    logic [AMP_W-1:0]   amp;
    logic [WIDTH_W-1:0] width;
  } surf_fields_t;

  surf_fields_t             surf_q;
  surf_fields_t             surf_new;
  surf_lane_t               surf_lane;
  logic         [RANGE_W:0] range_sum;

  assign surf_lane = surf_regs_result.lane[surf_regs_result.use_nir];
  assign range_sum = {1'b0, range_base_q} + (RANGE_W + 1)'(surf_lane.pos);

  always_comb begin
    surf_new = '0;
    if (surf_lane.found) begin
      surf_new.found    = 1'b1;
      surf_new.nir      = surf_regs_result.use_nir;
      surf_new.clipped  = surf_lane.clipped;
      surf_new.edge_hit = surf_lane.edge_hit;
      surf_new.range    = range_sum[RANGE_W] ? '1 : range_sum[RANGE_W-1:0];
      surf_new.amp      = (|surf_lane.amp[FILT_W-1:AMP_W]) ? '1 : surf_lane.amp[AMP_W-1:0];
      surf_new.width    = surf_lane.width;
    end
  end

  // The end of the gate clears the surface, so a record whose result never
  // came goes out without a surface
  always_ff @(posedge clk) begin
    if (capture_regs_gate_end || surf_regs_valid) begin
      surf_q <= capture_regs_gate_end ? '0 : surf_new;
    end
  end

  // --------------------------------------------------------------------------
  // Bottom fields
  // --------------------------------------------------------------------------

  // SHALLOW and START_EDGE describe the start of the search, so they stand
  // without a bottom
  typedef struct packed {
    logic                    found;
    logic                    edge_hit;
    logic                    shallow;
    logic                    start_edge;
    logic [WATER_PATH_W-1:0] water_path;
    logic [AMP_W-1:0]        amp;
    logic [WIDTH_W-1:0]      width;
    logic [CONF_W-1:0]       conf;
  } bottom_fields_t;

  bottom_fields_t bottom_q;
  bottom_fields_t bottom_new;

  always_comb begin
    bottom_new         = '0;
    bottom_new.shallow = bottom_regs_result.shallow;
    bottom_new.start_edge = bottom_regs_result.start_edge;
    if (bottom_regs_result.found) begin
      bottom_new.found = 1'b1;
      bottom_new.edge_hit = bottom_regs_result.edge_hit;
      bottom_new.water_path = bottom_regs_result.water_path;
      bottom_new.amp        = (|bottom_regs_result.amp[FILT_W-1:AMP_W]) ? '1 :
                              bottom_regs_result.amp[AMP_W-1:0];
      bottom_new.width = bottom_regs_result.width;
      bottom_new.conf = bottom_regs_result.conf;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_regs_gate_end || bottom_regs_valid) begin
      bottom_q <= capture_regs_gate_end ? '0 : bottom_new;
    end
  end

  // --------------------------------------------------------------------------
  // Range fields
  // --------------------------------------------------------------------------

  // The depth and offset are taken as they come and zeroed at the record
  // when the gate has no bottom
  range_result_t range_q;

  always_ff @(posedge clk) begin
    if (capture_regs_gate_end || range_regs_valid) begin
      range_q <= capture_regs_gate_end ? '0 : range_regs_result;
    end
  end

  // --------------------------------------------------------------------------
  // Lost records
  // --------------------------------------------------------------------------

  logic [OVERRUN_DELAY-1:0] overrun_q;
  logic [       LOST_W-1:0] lost_q;
  logic [         LOST_W:0] lost_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_q <= '0;
    end else begin
      overrun_q <= {overrun_q[OVERRUN_DELAY-2:0], capture_regs_overrun};
    end
  end

  // Losses at the edge of a push count toward the next record
  assign lost_sum = (LOST_W + 1)'(record_push ? '0 : lost_q) + (LOST_W + 1)'(record_drop) +
                    (LOST_W + 1)'(overrun_q[OVERRUN_DELAY-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else if (record_push || record_drop || overrun_q[OVERRUN_DELAY-1]) begin
      lost_q <= (lost_sum > (LOST_W + 1)'(LOST_MAX)) ? LOST_MAX : lost_sum[LOST_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Record
  // --------------------------------------------------------------------------

  record_t record;

  always_comb begin
    record            = '0;
    record.seq        = shot_q.seq;
    record.tod        = shot_q.tod;
    record.gen        = shot_q.gen;
    record.lost       = lost_q;
    record.k          = shot_q.k;
    record.count      = acc_q.count;
    record.surf_range = surf_q.range;
    record.surf_amp   = surf_q.amp;
    record.surf_width = surf_q.width;
    record.water_path = bottom_q.water_path;
    record.bot_amp    = bottom_q.amp;
    record.bot_width  = bottom_q.width;
    record.conf       = bottom_q.conf;
    if (bottom_q.found) begin
      record.depth_mm = range_q.depth_mm;
      record.horiz_mm = range_q.horiz_mm;
    end
    record.flags[FLAG_NO_SURFACE]     = !surf_q.found;
    record.flags[FLAG_SURF_NIR]       = surf_q.nir;
    record.flags[FLAG_SURF_CLIPPED]   = surf_q.clipped;
    record.flags[FLAG_SURF_EDGE]      = surf_q.edge_hit;
    record.flags[FLAG_NO_BOTTOM]      = !bottom_q.found;
    record.flags[FLAG_BOT_EDGE]       = bottom_q.edge_hit;
    record.flags[FLAG_SHALLOW]        = bottom_q.shallow;
    record.flags[FLAG_T0_MISSING]     = shot_q.t0_missing;
    record.flags[FLAG_DEFERRED]       = shot_q.deferred;
    record.flags[FLAG_TRIG_SKEW]      = shot_q.trig_skew;
    record.flags[FLAG_SAMPLE_INVALID] = shot_q.sample_invalid;
    record.flags[FLAG_NAV_STALE]      = range_q.nav_stale;
    record.flags[FLAG_SATURATED]      = acc_q.saturated;
    record.flags[FLAG_LOST]           = lost_q != '0;
    record.flags[FLAG_FINAL]          = acc_q.final_shot;
    record.flags[FLAG_START_EDGE]     = bottom_q.start_edge;
  end

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------

  logic                                   queue_pop;
  logic [$clog2(OUT_QUEUE_DEPTH + 1)-1:0] queue_count;

  assign queue_pop = m_rec_tready && !queue_empty;

  slr_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(OUT_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_push),
      .push_data(record),
      .pop      (queue_pop),
      .pop_data (m_rec_tdata),
      .full     (queue_full),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign m_rec_tvalid              = !queue_empty;
  assign m_rec_tlast               = 1'b1;

  assign packer_counters_record    = record_push;
  assign packer_counters_dropped   = record_drop;
  assign packer_counters_nav_stale = record_push && record.flags[FLAG_NAV_STALE];
  assign packer_counters_saturated = record_push && record.flags[FLAG_SATURATED];

  // --------------------------------------------------------------------------
  // Unused inputs
  // --------------------------------------------------------------------------

  // The accumulator gives the delay, fraction and shot count of the record.
  // The lane bin and fraction and the bottom position serve the bottom
  // search and the range unit only. The queue depth is read only through
  // full and empty.
  logic unused_inputs;
  assign unused_inputs = &{
    1'b0,
    capture_regs_shot.shots,
    capture_regs_shot.delay,
    capture_regs_shot.bound_delay,
    capture_regs_shot.t0_frac,
    accum_regs_result.sum_record,
    surf_lane.bin,
    surf_lane.frac,
    bottom_regs_result.pos,
    queue_count
  };

endmodule
