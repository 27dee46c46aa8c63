// ============================================================================
// slr_regs_chk.sv : bound assertions for slr_regs
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */

module slr_regs_chk
  import slr_pkg::*;
#(
    parameter int unsigned COUNTERS = 10
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                     s_axil_awvalid,
    input logic                     s_axil_awready,
    input logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                     s_axil_wvalid,
    input logic                     s_axil_wready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                     s_axil_arvalid,
    input logic                     s_axil_arready,
    input logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,

    // Record stream
    input logic                m_rec_tvalid,
    input logic                m_rec_tready,
    input logic [RECORD_W-1:0] m_rec_tdata,
    input logic                m_rec_tlast,

    // Capture, results and tables
    input place_set_t  regs_capture_place_sw,
    input place_set_t  regs_capture_place_staged,
    input logic        regs_capture_commit_pending,
    input logic        capture_regs_commit_step1,
    input logic        capture_regs_commit_step2,
    input logic        capture_regs_gate_end,
    // Only some fields of the event and response structs are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input cap_events_t capture_regs_events,
    input table_rsp_t  gain_regs_table_rsp,
    input table_rsp_t  bottom_regs_table_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        surf_regs_valid,
    input logic        bottom_regs_valid,
    input logic        range_regs_valid,
    input proc_set_t   regs_proc,
    input logic        regs_gain_table_bank,
    input table_req_t  regs_gain_table_req,
    input logic        regs_bottom_table_bank,
    input table_req_t  regs_bottom_table_req,

    // Internal state
    input logic                                    map_counters_clear,
    input logic      [COUNTERS-1:0][COUNTER_W-1:0] counters_map_value,
    input logic                                    commit_busy,
    input logic                                    commit_step1,
    input logic                                    commit_step2,
    input logic                                    idle_commit,
    input proc_set_t                               sw_proc,
    input proc_set_t                               staged_proc,
    input logic                                    record_push,
    input logic                                    record_drop,
    input logic                                    queue_full
);

  // Edges from the one sampling the end-of-gate pulse to the push edge
  localparam int unsigned SLOT_EDGES = SLOT_CYCLES - GATE_END_LATENCY - 1;

  localparam int unsigned SLOT_AGE_W = $clog2(SLOT_EDGES + 1);

  localparam int unsigned TABLE_BIT = AXIL_ADDR_W - 1;
  localparam int unsigned DECAY_BIT = AXIL_ADDR_W - 2;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned TABLES = 2;

  // A swap in cycle X orders after it every table read with its AR handshake
  // in X - 3 or later, so a read sees the bank of the fourth cycle after AR
  localparam int unsigned READ_ORDER_AGE = 4;
  localparam int unsigned READ_AGE_W = 3;

  // --------------------------------------------------------------------------
  // Checker state
  // --------------------------------------------------------------------------

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic aw_open_q;
  logic w_open_q;
  logic ar_open_q;
  logic write_table_q;
  logic read_table_q;
  logic read_decay_q;
  logic [TABLE_ADDR_W-1:0] read_word_q;
  logic write_table;
  logic read_table;
  logic slot_open_q;
  logic result_seen_q;
  logic bottom_seen_q;
  logic range_seen_q;
  logic step1_done_q;
  logic [SLOT_AGE_W-1:0] slot_age_q;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign write_table = aw_take ? s_axil_awaddr[TABLE_BIT] : write_table_q;
  assign read_table = s_axil_araddr[TABLE_BIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q     <= 1'b0;
      w_open_q      <= 1'b0;
      ar_open_q     <= 1'b0;
      write_table_q <= 1'b0;
      read_table_q  <= 1'b0;
      read_decay_q  <= 1'b0;
      read_word_q   <= '0;
      slot_open_q   <= 1'b0;
      result_seen_q <= 1'b0;
      bottom_seen_q <= 1'b0;
      range_seen_q  <= 1'b0;
      step1_done_q  <= 1'b0;
      slot_age_q    <= '0;
    end else begin
      if (aw_take) begin
        aw_open_q     <= 1'b1;
        write_table_q <= write_table;
      end else if (s_axil_bvalid && s_axil_bready) begin
        aw_open_q <= 1'b0;
      end
      if (w_take) begin
        w_open_q <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        w_open_q <= 1'b0;
      end
      if (ar_take) begin
        ar_open_q    <= 1'b1;
        read_table_q <= read_table;
        read_decay_q <= s_axil_araddr[DECAY_BIT];
        read_word_q  <= s_axil_araddr[WORD_LSB+:TABLE_ADDR_W];
      end else if (s_axil_rvalid && s_axil_rready) begin
        ar_open_q <= 1'b0;
      end
      if (capture_regs_gate_end) begin
        slot_open_q   <= 1'b1;
        result_seen_q <= 1'b0;
        bottom_seen_q <= 1'b0;
        range_seen_q  <= 1'b0;
        slot_age_q    <= SLOT_AGE_W'(1);
      end else if (record_push || record_drop) begin
        slot_open_q <= 1'b0;
      end else if (slot_open_q && slot_age_q != '1) begin
        slot_age_q <= slot_age_q + 1'b1;
      end
      if (surf_regs_valid) begin
        result_seen_q <= 1'b1;
      end
      if (bottom_regs_valid) begin
        bottom_seen_q <= 1'b1;
      end
      if (range_regs_valid) begin
        range_seen_q <= 1'b1;
      end
      if (commit_step2) begin
        step1_done_q <= 1'b0;
      end else if (commit_step1) begin
        step1_done_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // With a random start state the reset may be low from time 0, so its fall
  // never reaches the flops and they clear only at the first rising edge. The
  // check starts after that edge.
  logic armed;

  initial begin
    armed = 1'b0;
    @(posedge clk);
    armed = 1'b1;
  end

  a_no_transfer_in_reset :
  assert property (@(posedge clk) armed && !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !m_rec_tvalid)
  else $error("slr_regs: a port takes a transfer in reset");

  a_ready_after_reset :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> s_axil_awready && s_axil_wready && s_axil_arready)
  else $error("slr_regs: readies low in the first cycle after reset");

  // --------------------------------------------------------------------------
  // AXI4-Lite handshakes
  // --------------------------------------------------------------------------

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("slr_regs: AW dropped or changed before its handshake");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("slr_regs: W dropped or changed before its handshake");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("slr_regs: AR dropped or changed before its handshake");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("slr_regs: write response dropped or changed before its handshake");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("slr_regs: read response dropped or changed before its handshake");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_take -> !aw_open_q) && (w_take -> !w_open_q))
  else $error("slr_regs: a second write taken while one is in progress");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> !ar_open_q)
  else $error("slr_regs: a second read taken while one is in progress");

  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open_q && w_open_q)
  else $error("slr_regs: write response without both halves of a write");

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open_q)
  else $error("slr_regs: read response without a read");

  // A register write answers in the cycle after its later half
  a_b_register_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_take || aw_open_q) && (w_take || w_open_q) && (aw_take || w_take) && !write_table
      |=> s_axil_bvalid)
  else $error("slr_regs: register write not answered in the next cycle");

  a_r_register_timing :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take && !read_table |=> s_axil_rvalid)
  else $error("slr_regs: register read not answered in the next cycle");

  a_r_table_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_axil_rvalid
  ) && read_table_q |-> $past(
      gain_regs_table_rsp.ack || bottom_regs_table_rsp.ack
  ))
  else $error("slr_regs: table read answered before its acknowledge");

  // --------------------------------------------------------------------------
  // Table port
  // --------------------------------------------------------------------------

  table_req_t [TABLES-1:0] table_req;
  logic       [TABLES-1:0] table_ack;

  assign table_req = {regs_bottom_table_req, regs_gain_table_req};
  assign table_ack = {bottom_regs_table_rsp.ack, gain_regs_table_rsp.ack};

  for (genvar table_index = 0; table_index < TABLES; table_index++) begin : g_table
    // Only a write must hold its data. A read leaves wdata unused, and wdata
    // follows the W register, which any W handshake loads while a read waits.
    a_table_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_req[table_index].req && !table_ack[table_index] |=>
        table_req[table_index].req && $stable(
        table_req[table_index].we
    ) && $stable(
        table_req[table_index].addr
    ) && (!table_req[table_index].we || $stable(
        table_req[table_index].wdata
    )))
    else
      $error("slr_regs: table %0d request dropped or changed before its acknowledge", table_index);

    a_table_ack_with_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_ack[table_index] |-> table_req[table_index].req)
    else $error("slr_regs: table %0d acknowledge without a request", table_index);

    a_table_req_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_ack[table_index] |=> !table_req[table_index].req)
    else $error("slr_regs: table %0d request not dropped after its acknowledge", table_index);

    a_table_write_idle_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_req[table_index].req && table_req[table_index].we |-> !commit_busy)
    else $error("slr_regs: table %0d written during a commit", table_index);
  end

  a_table_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(regs_gain_table_req.req && regs_bottom_table_req.req))
  else $error("slr_regs: both tables requested at once");

  // --------------------------------------------------------------------------
  // Table reads and bank swaps
  // --------------------------------------------------------------------------

  // A read may meet a bank swap, but the word that it returns must come from
  // an access during which the bank of its table held one value, from the
  // first cycle of its request to its acknowledge
  logic [    TABLES-1:0] table_bank;
  logic [    TABLES-1:0] table_bank_q;
  logic [    TABLES-1:0] table_req_q;
  logic [    TABLES-1:0] table_issue;
  logic [    TABLES-1:0] table_moved;
  logic [    TABLES-1:0] table_moved_q;
  logic [    TABLES-1:0] table_read_clean;
  logic [    TABLES-1:0] table_read_moved;
  logic [    TABLES-1:0] table_issue_bank;
  logic [    TABLES-1:0] table_issue_bank_q;
  logic                  read_clean;
  logic [READ_AGE_W-1:0] read_age_q;
  logic                  read_order_bank;
  logic                  read_order_bank_q;
  logic                  read_in_order;

  assign table_bank = {regs_bottom_table_bank, regs_gain_table_bank};

  for (genvar table_index = 0; table_index < TABLES; table_index++) begin : g_table_swap
    assign table_issue[table_index] = table_req[table_index].req && !table_req_q[table_index];
    assign table_moved[table_index] = !table_issue[table_index] &&
        (table_moved_q[table_index] || table_bank[table_index] != table_bank_q[table_index]);
    assign table_read_clean[table_index] = table_ack[table_index] &&
        !table_req[table_index].we && !table_moved[table_index] &&
        table_req[table_index].addr == read_word_q;
    assign table_read_moved[table_index] = table_ack[table_index] &&
        !table_req[table_index].we && table_moved[table_index];
    assign table_issue_bank[table_index] = table_issue[table_index] ?
        table_bank[table_index] : table_issue_bank_q[table_index];
  end

  assign read_clean = table_read_clean[read_decay_q];

  // The word must come from the bank that is inactive in the ordering cycle,
  // which is no earlier than the acknowledge
  assign read_order_bank = (read_age_q == READ_AGE_W'(READ_ORDER_AGE)) ?
      table_bank[read_decay_q] : read_order_bank_q;
  assign read_in_order = read_age_q >= READ_AGE_W'(READ_ORDER_AGE) &&
      table_issue_bank[read_decay_q] == read_order_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_bank_q       <= '0;
      table_req_q        <= '0;
      table_moved_q      <= '0;
      table_issue_bank_q <= '0;
      read_age_q         <= '0;
      read_order_bank_q  <= 1'b0;
    end else begin
      table_bank_q       <= table_bank;
      table_issue_bank_q <= table_issue_bank;
      read_order_bank_q  <= read_order_bank;
      if (ar_take) begin
        read_age_q <= READ_AGE_W'(1);
      end else if (read_age_q != '0 && read_age_q != '1) begin
        read_age_q <= read_age_q + 1'b1;
      end
      for (int table_index = 0; table_index < TABLES; table_index++) begin
        table_req_q[table_index]   <= table_req[table_index].req;
        table_moved_q[table_index] <= table_req[table_index].req && table_moved[table_index];
      end
    end
  end

  a_table_read_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_axil_rvalid
  ) && read_table_q |-> $past(
      read_clean
  ))
  else $error("slr_regs: table read answered with a word read across a bank swap");

  a_table_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_axil_rvalid
  ) && read_table_q |-> $past(
      read_in_order
  ))
  else $error("slr_regs: table read answered from the bank on the wrong side of a swap");

  c_table_read_meets_swap :
  cover property (@(posedge clk) disable iff (!rst_n) read_table_q && (|table_read_moved));

  // --------------------------------------------------------------------------
  // Record slot and output queue
  // --------------------------------------------------------------------------

  a_queue_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |-> !queue_full)
  else $error("slr_regs: output queue pushed while full");

  a_slot_after_gate_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_regs_gate_end |-> ##SLOT_EDGES (record_push || record_drop))
  else $error("slr_regs: no record slot %0d cycles after the end of a gate", SLOT_EDGES);

  a_slot_only_after_gate_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_push || record_drop |-> slot_open_q && slot_age_q == SLOT_AGE_W'(SLOT_EDGES))
  else $error("slr_regs: record slot without an end of gate %0d cycles before", SLOT_EDGES);

  a_slot_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(record_push && record_drop))
  else $error("slr_regs: record pushed and dropped at once");

  a_record_visible :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |=> m_rec_tvalid)
  else $error("slr_regs: pushed record not offered in the next cycle");

  a_single_slot :
  assert property (@(posedge clk) disable iff (!rst_n) capture_regs_gate_end |-> !slot_open_q)
  else $error("slr_regs: a second gate ended while a record slot was pending");

  a_result_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      surf_regs_valid |-> slot_open_q && !result_seen_q && !(record_push || record_drop))
  else $error("slr_regs: surface result outside its record slot");

  a_result_before_slot :
  assert property (@(posedge clk) disable iff (!rst_n) record_push || record_drop |-> result_seen_q)
  else $error("slr_regs: record slot reached before the surface result");

  a_bottom_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      bottom_regs_valid |-> slot_open_q && !bottom_seen_q && !(record_push || record_drop))
  else $error("slr_regs: bottom result outside its record slot");

  a_bottom_before_slot :
  assert property (@(posedge clk) disable iff (!rst_n) record_push || record_drop |-> bottom_seen_q)
  else $error("slr_regs: record slot reached before the bottom result");

  a_range_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      range_regs_valid |-> slot_open_q && !range_seen_q && !(record_push || record_drop))
  else $error("slr_regs: range result outside its record slot");

  a_range_before_slot :
  assert property (@(posedge clk) disable iff (!rst_n) record_push || record_drop |-> range_seen_q)
  else $error("slr_regs: record slot reached before the range result");

  a_record_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_tvalid |-> m_rec_tlast)
  else $error("slr_regs: record without tlast");

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_tvalid && !m_rec_tready |=> m_rec_tvalid && $stable(
      m_rec_tdata
  ))
  else $error("slr_regs: record dropped or changed before its transfer");

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------

  a_step1_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_regs_commit_step1 |-> regs_capture_commit_pending)
  else $error("slr_regs: commit step 1 without a pending commit");

  a_step2_after_step1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_regs_commit_step2 |-> commit_busy && !regs_capture_commit_pending)
  else $error("slr_regs: commit step 2 before step 1");

  a_step_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_step2 && !idle_commit |-> step1_done_q)
  else $error("slr_regs: commit step 2 taken without an earlier step 1");

  a_idle_both_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_commit |-> commit_step2 && (commit_step1 || step1_done_q))
  else $error("slr_regs: idle commit did not finish the commit");

  a_settings_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_capture_commit_pending && !commit_step1 |=>
      $stable(
      sw_proc
  ) && $stable(
      regs_capture_place_sw
  ))
  else $error("slr_regs: settings written while a commit waits for step 1");

  a_staged_at_step1 :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_step1 |=> $stable(
      staged_proc
  ) && $stable(
      regs_capture_place_staged
  ))
  else $error("slr_regs: staged copy changed outside commit step 1");

  a_active_at_step2 :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_step2 |=> $stable(
      regs_proc
  ) && $stable(
      regs_gain_table_bank
  ) && $stable(
      regs_bottom_table_bank
  ))
  else $error("slr_regs: active copy or bank changed outside commit step 2");

  // Whole copies: the staged copy takes every field of the software copy at
  // step 1, and the active copy every field of the staged copy at step 2
  a_staged_whole_at_step1 :
  assert property (@(posedge clk) disable iff (!rst_n) commit_step1 |=> staged_proc == $past(
      sw_proc
  ) && regs_capture_place_staged == $past(
      regs_capture_place_sw
  ))
  else $error("slr_regs: staged copy is not the whole software copy after commit step 1");

  a_active_whole_at_step2 :
  assert property (@(posedge clk) disable iff (!rst_n) commit_step2 |=> regs_proc == staged_proc)
  else $error("slr_regs: active copy is not the whole staged copy after commit step 2");

  a_generation_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_capture_place_sw.gen == regs_capture_place_staged.gen + GEN_W'(1))
  else $error("slr_regs: software generation is not the staged one plus one");

  a_busy_covers_pending :
  assert property (@(posedge clk) disable iff (!rst_n) regs_capture_commit_pending |-> commit_busy)
  else $error("slr_regs: commit pending without busy");

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    logic [COUNTER_W-1:0] value_q;

    always_ff @(posedge clk) begin
      value_q <= counters_map_value[index];
    end

    a_counter_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        !map_counters_clear |=> counters_map_value[index] - value_q <= 1)
    else $error("slr_regs: counter %0d moved by more than one", index);

    a_counter_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        map_counters_clear |=> counters_map_value[index] <= 1)
    else $error("slr_regs: counter %0d not cleared", index);
  end

  a_trigger_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(capture_regs_events.trig_accepted && capture_regs_events.trig_overrun))
  else $error("slr_regs: trigger both accepted and overrun");

endmodule

bind slr_regs slr_regs_chk #(
    .COUNTERS(COUNTERS)
) u_slr_regs_chk (
    .*,
    .commit_busy (u_map.commit_busy_q),
    .commit_step1(u_map.commit_step1),
    .commit_step2(u_map.commit_step2),
    .idle_commit (u_map.idle_commit),
    .sw_proc     (u_map.sw_proc_q),
    .staged_proc (u_map.staged_proc_q),
    .record_push (u_packer.record_push),
    .record_drop (u_packer.record_drop),
    .queue_full  (u_packer.queue_full)
);

/* verilator lint_on SYNCASYNCNET */
