// ============================================================================
// slr_capture_queue.sv : shot queue entries, pointers and occupancy
// ============================================================================

module slr_capture_queue
  import slr_pkg::*;
  import slr_capture_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           trig_queue_accept,
    output logic                           queue_trig_full,
    input  logic                           trig_queue_alloc_s1,
    input  shot_trig_t                     trig_queue_shot_s1,
    input  logic                           t0_queue_first_decided,
    input  t0_decision_t                   t0_queue_first,
    output logic         [     SLOT_W-1:0] queue_t0_slot,
    input  t0_write_t                      t0_queue_decide,
    input  frac_write_t                    t0_queue_frac,
    input  place_write_t                   place_queue_write,
    input  logic                           stream_queue_retire,
    output logic         [     SLOT_W-1:0] queue_place_slot,
    output shot_entry_t                    queue_place_entry,
    output shot_entry_t                    queue_stream_entry,
    output logic         [OCCUPANCY_W-1:0] queue_count
);

  localparam int unsigned DEPTH = SHOT_QUEUE_DEPTH;

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    next_slot = (slot == SLOT_W'(DEPTH - 1)) ? '0 : slot + SLOT_W'(1);
  endfunction

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------

  // A shot counts from the cycle after its trigger to its gate's last bus
  // cycle, so the count moves at the trigger edge, ahead of the entry write.
  logic [OCCUPANCY_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (trig_queue_accept != stream_queue_retire) begin
      count_q <= trig_queue_accept ? count_q + OCCUPANCY_W'(1) : count_q - OCCUPANCY_W'(1);
    end
  end

  assign queue_trig_full = (count_q == OCCUPANCY_W'(DEPTH));
  assign queue_count     = count_q;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  logic [SLOT_W-1:0] alloc_ptr_q;
  logic [SLOT_W-1:0] place_ptr_q;
  logic [SLOT_W-1:0] stream_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q  <= '0;
      place_ptr_q  <= '0;
      stream_ptr_q <= '0;
    end else begin
      if (trig_queue_alloc_s1) begin
        alloc_ptr_q <= next_slot(alloc_ptr_q);
      end
      if (place_queue_write.valid) begin
        place_ptr_q <= next_slot(place_ptr_q);
      end
      if (stream_queue_retire) begin
        stream_ptr_q <= next_slot(stream_ptr_q);
      end
    end
  end

  assign queue_t0_slot    = alloc_ptr_q;
  assign queue_place_slot = place_ptr_q;

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  logic         [ DEPTH-1:0] allocated_q;
  logic         [ DEPTH-1:0] decided_q;
  logic         [ DEPTH-1:0] placed_q;
  shot_trig_t                trig_q      [DEPTH];
  t0_decision_t              t0_q        [DEPTH];
  logic         [FRAC_W-1:0] frac_q      [DEPTH];
  gate_place_t               place_q     [DEPTH];

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_entry
    logic alloc_hit;
    logic decide_hit;
    logic frac_hit;
    logic place_hit;
    logic retire_hit;

    assign alloc_hit  = trig_queue_alloc_s1 && (alloc_ptr_q == SLOT_W'(slot));
    assign decide_hit = t0_queue_decide.valid && (t0_queue_decide.slot == SLOT_W'(slot));
    assign frac_hit   = t0_queue_frac.valid && (t0_queue_frac.slot == SLOT_W'(slot));
    assign place_hit  = place_queue_write.valid && (place_queue_write.slot == SLOT_W'(slot));
    assign retire_hit = stream_queue_retire && (stream_ptr_q == SLOT_W'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        allocated_q[slot] <= 1'b0;
        decided_q[slot]   <= 1'b0;
        placed_q[slot]    <= 1'b0;
      end else if (alloc_hit) begin
        allocated_q[slot] <= 1'b1;
        decided_q[slot]   <= t0_queue_first_decided;
        placed_q[slot]    <= 1'b0;
      end else begin
        if (retire_hit) begin
          allocated_q[slot] <= 1'b0;
        end
        if (decide_hit) begin
          decided_q[slot] <= 1'b1;
        end
        if (place_hit) begin
          placed_q[slot] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_hit) begin
        trig_q[slot] <= trig_queue_shot_s1;
      end
      if (alloc_hit) begin
        t0_q[slot] <= t0_queue_first;
      end else if (decide_hit) begin
        t0_q[slot] <= t0_queue_decide.decision;
      end
      // A missing T0 keeps the fraction of 0 written here
      if (alloc_hit) begin
        frac_q[slot] <= '0;
      end else if (frac_hit) begin
        frac_q[slot] <= t0_queue_frac.frac;
      end
      if (place_hit) begin
        place_q[slot] <= place_queue_write.place;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------

  always_comb begin
    queue_place_entry.allocated = allocated_q[place_ptr_q];
    queue_place_entry.decided   = decided_q[place_ptr_q];
    queue_place_entry.placed    = placed_q[place_ptr_q];
    queue_place_entry.trig      = trig_q[place_ptr_q];
    queue_place_entry.t0        = t0_q[place_ptr_q];
    queue_place_entry.t0_frac   = frac_q[place_ptr_q];
    queue_place_entry.place     = place_q[place_ptr_q];
  end

  always_comb begin
    queue_stream_entry.allocated = allocated_q[stream_ptr_q];
    queue_stream_entry.decided   = decided_q[stream_ptr_q];
    queue_stream_entry.placed    = placed_q[stream_ptr_q];
    queue_stream_entry.trig      = trig_q[stream_ptr_q];
    queue_stream_entry.t0        = t0_q[stream_ptr_q];
    queue_stream_entry.t0_frac   = frac_q[stream_ptr_q];
    queue_stream_entry.place     = place_q[stream_ptr_q];
  end

endmodule
