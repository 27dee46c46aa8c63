// ============================================================================
// slr_fv_slot.sv : record slot and output queue of the register unit
// ============================================================================

module slr_fv_slot
  import slr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                     s_axil_awvalid,
    input logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_bready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_rready,

    // Record stream
    input logic m_rec_tready,

    // Capture
    input logic        capture_regs_commit_step1,
    input logic        capture_regs_commit_step2,
    input logic        capture_regs_idle,
    input logic        capture_regs_gate_end,
    input shot_info_t  capture_regs_shot,
    input cap_events_t capture_regs_events,

    // Tables and results
    input table_rsp_t     gain_regs_table_rsp,
    input table_rsp_t     bottom_regs_table_rsp,
    input logic           accum_regs_valid,
    input acc_result_t    accum_regs_result,
    input logic           surf_regs_valid,
    input surf_result_t   surf_regs_result,
    input logic           bottom_regs_valid,
    input bottom_result_t bottom_regs_result,
    input logic           range_regs_valid,
    input range_result_t  range_regs_result
);

  localparam int unsigned SINCE_W = 8;
  localparam int unsigned HELD_W = $clog2(OUT_QUEUE_DEPTH + 1);

  // Edges from the one sampling the end-of-gate pulse to the push edge
  localparam int unsigned SLOT_EDGES = SLOT_CYCLES - GATE_END_LATENCY - 1;
  // Cycles from one end-of-gate pulse to the next that the capture unit
  // keeps: a gate of GATE_BEATS bus cycles opens GATE_SPACING cycles or more
  // after the previous one closed
  localparam int unsigned GATE_END_GAP = GATE_SPACING + GATE_BEATS - 1;

  logic started;

  slr_fv_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // --------------------------------------------------------------------------
  // Register unit
  // --------------------------------------------------------------------------

  logic                         s_axil_awready;
  logic                         s_axil_wready;
  logic       [            1:0] s_axil_bresp;
  logic                         s_axil_bvalid;
  logic                         s_axil_arready;
  logic       [AXIL_DATA_W-1:0] s_axil_rdata;
  logic       [            1:0] s_axil_rresp;
  logic                         s_axil_rvalid;
  logic                         m_rec_tvalid;
  logic       [   RECORD_W-1:0] m_rec_tdata;
  logic                         m_rec_tlast;
  logic                         regs_capture_enable;
  logic                         regs_capture_commit_pending;
  place_set_t                   regs_capture_place_sw;
  place_set_t                   regs_capture_place_staged;
  proc_set_t                    regs_proc;
  logic                         regs_gain_table_bank;
  table_req_t                   regs_gain_table_req;
  logic                         regs_bottom_table_bank;
  table_req_t                   regs_bottom_table_req;
  logic                         regs_range_flush;

  slr_regs u_regs (.*);

  logic record_push;
  logic record_drop;
  logic slot_pending;
  logic [$clog2(SLOT_CYCLES)-1:0] slot_count;
  logic [HELD_W-1:0] queue_count;
  record_t record;

  assign record_push  = u_regs.u_packer.record_push;
  assign record_drop  = u_regs.u_packer.record_drop;
  assign slot_pending = u_regs.u_packer.slot_pending_q;
  assign slot_count   = u_regs.u_packer.slot_count_q;
  assign queue_count  = u_regs.u_packer.queue_count;
  assign record       = u_regs.u_packer.record;

  // --------------------------------------------------------------------------
  // Assumptions
  // --------------------------------------------------------------------------

  // The capture unit spaces its end-of-gate pulses by GATE_END_GAP cycles or
  // more (proved on the capture unit)
  logic [SINCE_W-1:0] since_q;
  logic               seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '0;
      seen_q  <= 1'b0;
    end else if (capture_regs_gate_end) begin
      since_q <= SINCE_W'(1);
      seen_q  <= 1'b1;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  always_comb begin
    if (started && capture_regs_gate_end) begin
      assume (!seen_q || since_q >= SINCE_W'(GATE_END_GAP));
    end
  end

  // --------------------------------------------------------------------------
  // Reference counts
  // --------------------------------------------------------------------------

  // RECORDS and DROPPED counters one cycle back
  localparam int unsigned CNT_RECORDS = 1;
  localparam int unsigned CNT_DROPPED = 2;

  logic [COUNTER_W-1:0] records_count;
  logic [COUNTER_W-1:0] dropped_count;
  logic [COUNTER_W-1:0] records_count_q;
  logic [COUNTER_W-1:0] dropped_count_q;
  logic                 push_q;
  logic                 drop_q;
  logic                 clear_q;
  logic                 count_valid_q;

  assign records_count = u_regs.counters_map_value[CNT_RECORDS];
  assign dropped_count = u_regs.counters_map_value[CNT_DROPPED];

  always_ff @(posedge clk) begin
    records_count_q <= records_count;
    dropped_count_q <= dropped_count;
    push_q          <= record_push;
    drop_q          <= record_drop;
    clear_q         <= u_regs.map_counters_clear;
    count_valid_q   <= started && rst_n;
  end

  // A counter steps by its event, stops at its limit, and after a clear
  // holds the event of the clear cycle
  function automatic logic counted(input logic [COUNTER_W-1:0] value,
                                   input logic [COUNTER_W-1:0] previous, input logic counted_event,
                                   input logic clear);
    if (clear) begin
      return value == COUNTER_W'(counted_event);
    end
    return value == ((previous == '1) ? previous : previous + COUNTER_W'(counted_event));
  endfunction

  // Records held in the output queue, counted from the handshakes
  logic [HELD_W-1:0] held_q;
  logic              record_taken;

  assign record_taken = m_rec_tvalid && m_rec_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(record_push) - HELD_W'(record_taken);
    end
  end

  // Ends of gates not yet answered by a push or a drop
  logic [1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + 2'(capture_regs_gate_end) - 2'(record_push || record_drop);
    end
  end

  // Shot of the last end of gate
  logic [SEQ_W-1:0] seq_q;
  logic [TOD_W-1:0] tod_q;
  logic [  K_W-1:0] k_q;
  logic [GEN_W-1:0] gen_q;

  always_ff @(posedge clk) begin
    if (capture_regs_gate_end) begin
      seq_q <= capture_regs_shot.seq;
      tod_q <= capture_regs_shot.tod;
      k_q   <= capture_regs_shot.k;
      gen_q <= capture_regs_shot.gen;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic slot_due;

  assign slot_due = seen_q && since_q == SINCE_W'(SLOT_EDGES);

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Latency: a push or a drop exactly SLOT_EDGES edges after the edge
      // that samples the end of gate, and at no other time
      a_slot_time : assert ((record_push || record_drop) == slot_due);
      a_slot_one_outcome : assert (!(record_push && record_drop));

      // Push when fewer than OUT_QUEUE_DEPTH records are held, else drop
      a_push_room : assert (!slot_due || record_push == (held_q < HELD_W'(OUT_QUEUE_DEPTH)));
      a_held_count : assert (queue_count == held_q);
      a_held_bound : assert (held_q <= HELD_W'(OUT_QUEUE_DEPTH));
      a_offered : assert (m_rec_tvalid == (held_q != '0));

      // One outcome per end of gate
      a_owed : assert (owed_q == 2'(slot_pending));
      a_owed_settled : assert (!(record_push || record_drop) || owed_q == 2'd1);

      // Every push is counted in RECORDS and every drop in DROPPED
      a_records_counted :
      assert (!count_valid_q || counted(records_count, records_count_q, push_q, clear_q));
      a_dropped_counted :
      assert (!count_valid_q || counted(dropped_count, dropped_count_q, drop_q, clear_q));

      // The record of a pending slot, pushed or dropped at its end, is the
      // shot of its end of gate
      a_record_shot :
      assert (!slot_pending || (record.seq == seq_q && record.tod == tod_q
                                                && record.k == k_q && record.gen == gen_q));

      // Timer state behind the latency
      a_timer_pending :
      assert (slot_pending == (seen_q && since_q >= SINCE_W'(1)
                                                 && since_q <= SINCE_W'(SLOT_EDGES)));
      a_timer_count :
      assert (!slot_pending || SINCE_W'(slot_count) == SINCE_W'(SLOT_EDGES) - since_q);
    end
  end

endmodule
