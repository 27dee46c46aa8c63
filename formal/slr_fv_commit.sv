// ============================================================================
// slr_fv_commit.sv : setting copies and commit steps
// ============================================================================

module slr_fv_commit
  import slr_pkg::*;
  import slr_capture_pkg::*;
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
    input logic                     m_rec_tready,

    // Trigger inputs
    input logic   [CHANNELS-1:0] adc_trigger,
    input logic   [   TOD_W-1:0] tod_time,
    input cycle_t                now,
    input logic                  queue_trig_full,

    // Rest of the capture unit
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

  localparam int unsigned REG_WORD_W = AXIL_ADDR_W - 3;
  localparam logic [REG_WORD_W-1:0] WORD_CTRL = REG_WORD_W'('h008 >> 2);
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_COMMIT = 1;

  logic started;

  slr_fv_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // --------------------------------------------------------------------------
  // Register unit and trigger stage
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
  logic                         capture_regs_commit_step1;

  slr_regs u_regs (.*);

  logic                   trig_queue_accept;
  logic                   trig_queue_alloc_s1;
  shot_trig_t             trig_queue_shot_s1;
  t0_search_t             trig_t0_search_s1;
  logic                   shot_seq_valid;
  logic       [SEQ_W-1:0] shot_seq_number;
  logic                   trig_event_accepted;
  logic                   trig_event_overrun;
  logic                   trig_event_skew;

  slr_capture_trig u_trig (.*);

  // --------------------------------------------------------------------------
  // Assumptions
  // --------------------------------------------------------------------------

  // The capture unit is never idle in the cycle after it accepts a trigger,
  // because the shot is then in its queue (proved on the capture unit)
  always_comb begin
    if (started && trig_queue_alloc_s1) begin
      assume (!capture_regs_idle);
    end
  end

  // --------------------------------------------------------------------------
  // Commit reference
  // --------------------------------------------------------------------------

  logic                  map_write;
  logic                  ctrl_write;
  logic                  commit_write;
  proc_set_t             sw_proc;
  proc_set_t             staged_proc;
  proc_set_t             active_proc;
  logic      [GEN_W-1:0] active_gen;
  logic                  packer_busy;

  assign map_write = u_regs.axil_map_write;
  assign ctrl_write   = map_write && u_regs.axil_map_write_word == WORD_CTRL
                      && u_regs.axil_map_write_strb[0];
  assign commit_write = ctrl_write && u_regs.axil_map_write_data[CTRL_COMMIT];
  assign sw_proc = u_regs.u_map.sw_proc_q;
  assign staged_proc = u_regs.u_map.staged_proc_q;
  assign active_proc = u_regs.u_map.active_proc_q;
  assign active_gen = u_regs.u_map.active_gen_q;
  assign packer_busy = capture_regs_gate_end || u_regs.u_packer.slot_pending_q;

  logic enable_q;
  logic busy_q;
  logic pending_q;
  logic idle_both;
  logic step1;
  logic step2;

  // Both steps at once while disabled with no shot in flight
  assign idle_both = busy_q && !enable_q && capture_regs_idle && !packer_busy;
  assign step1     = pending_q && (capture_regs_commit_step1 || idle_both);
  assign step2     = (busy_q && !pending_q && capture_regs_commit_step2) || idle_both;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q  <= 1'b0;
      busy_q    <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      if (ctrl_write) begin
        enable_q <= u_regs.axil_map_write_data[CTRL_ENABLE];
      end
      if (step2) begin
        busy_q <= 1'b0;
      end else if (commit_write) begin
        busy_q <= 1'b1;
      end
      if (step1) begin
        pending_q <= 1'b0;
      end else if (commit_write && !busy_q) begin
        pending_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Copies one cycle back
  // --------------------------------------------------------------------------

  logic                   past_valid_q;
  logic                   step1_q;
  logic                   step2_q;
  logic                   pending_past_q;
  logic                   gain_swap_q;
  logic                   decay_swap_q;
  place_set_t             sw_place_q;
  proc_set_t              sw_proc_q;
  place_set_t             staged_place_q;
  proc_set_t              staged_proc_q;
  proc_set_t              active_proc_q;
  logic       [GEN_W-1:0] active_gen_q;
  logic                   gain_bank_q;
  logic                   decay_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    step1_q        <= step1;
    step2_q        <= step2;
    pending_past_q <= pending_q;
    gain_swap_q    <= u_regs.u_map.gain_swap_q;
    decay_swap_q   <= u_regs.u_map.decay_swap_q;
    sw_place_q     <= regs_capture_place_sw;
    sw_proc_q      <= sw_proc;
    staged_place_q <= regs_capture_place_staged;
    staged_proc_q  <= staged_proc;
    active_proc_q  <= active_proc;
    active_gen_q   <= active_gen;
    gain_bank_q    <= regs_gain_table_bank;
    decay_bank_q   <= regs_bottom_table_bank;
  end

  // --------------------------------------------------------------------------
  // Shot copy
  // --------------------------------------------------------------------------

  function automatic logic [COUNT_W-1:0] shots_of(input logic [COUNT_W-1:0] shots);
    if (shots == '0) begin
      return COUNT_W'(1);
    end else if (shots > COUNT_W'(MAX_SHOTS)) begin
      return COUNT_W'(MAX_SHOTS);
    end
    return shots;
  endfunction

  function automatic logic [WIN_LAST_W-1:0] win_last_of(input place_set_t copy);
    return WIN_LAST_W'(copy.t0_win_start)
         + ((copy.t0_win_len == '0) ? '0 : WIN_LAST_W'(copy.t0_win_len - T0_WIN_W'(1)));
  endfunction

  // The copy of a shot taken in cycle c is compared with the staged copy in
  // cycle c + 2, after the step 1 that the shot may have performed
  logic       copy_check_q;
  shot_trig_t copy_shot_q;
  t0_search_t copy_search_q;
  logic       copy_step1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_check_q <= 1'b0;
    end else begin
      copy_check_q <= trig_queue_alloc_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (trig_queue_alloc_s1) begin
      copy_shot_q   <= trig_queue_shot_s1;
      copy_search_q <= trig_t0_search_s1;
      copy_step1_q  <= capture_regs_commit_step1;
    end
  end

  // Placement fields of a shot, from its trigger stage or from a copy
  typedef struct packed {
    logic [GEN_W-1:0]      gen;
    logic [CHANNELS-1:0]   ch_enable;
    logic [COUNT_W-1:0]    shots;
    logic [DELAY_W-1:0]    gate_delay;
    logic [DELAY_W-1:0]    delay_min;
    logic [DELAY_W-1:0]    delay_max;
    logic                  track_enable;
    logic [T0_WIN_W-1:0]   win_start;
    logic [WIN_LAST_W-1:0] win_last;
    logic [SAMPLE_W-1:0]   threshold;
    logic [DELAY_W-1:0]    nominal;
  } shot_fields_t;

  function automatic shot_fields_t fields_of_shot(input shot_trig_t shot, input t0_search_t search);
    shot_fields_t fields;
    fields.gen          = shot.gen;
    fields.ch_enable    = shot.ch_enable;
    fields.shots        = shot.shots;
    fields.gate_delay   = shot.gate_delay;
    fields.delay_min    = shot.delay_min;
    fields.delay_max    = shot.delay_max;
    fields.track_enable = shot.track_enable;
    fields.win_start    = search.win_start;
    fields.win_last     = search.win_last;
    fields.threshold    = search.threshold;
    fields.nominal      = search.nominal;
    return fields;
  endfunction

  function automatic shot_fields_t fields_of_copy(input place_set_t copy);
    shot_fields_t fields;
    fields.gen          = copy.gen;
    fields.ch_enable    = copy.ch_enable;
    fields.shots        = shots_of(copy.shots);
    fields.gate_delay   = copy.gate_delay;
    fields.delay_min    = copy.delay_min;
    fields.delay_max    = copy.delay_max;
    fields.track_enable = copy.track_enable;
    fields.win_start    = copy.t0_win_start;
    fields.win_last     = win_last_of(copy);
    fields.threshold    = copy.t0_threshold;
    fields.nominal      = copy.t0_nominal;
    return fields;
  endfunction

  place_set_t staged_place;
  logic       copy_matches;

  assign staged_place = regs_capture_place_staged;
  assign copy_matches = fields_of_shot(
      copy_shot_q, copy_search_q
  ) == fields_of_copy(
      staged_place
  ) && copy_shot_q.marked == copy_step1_q;

  // Copies against the cycle before
  logic staged_taken;
  logic staged_kept;
  logic active_taken;
  logic active_kept;
  logic sw_kept;

  assign staged_taken = staged_place == sw_place_q && staged_proc == sw_proc_q;
  assign staged_kept  = staged_place == staged_place_q && staged_proc == staged_proc_q;
  assign active_taken = active_proc == staged_proc && active_gen == staged_place.gen;
  assign active_kept  = active_proc == active_proc_q && active_gen == active_gen_q;
  assign sw_kept      = regs_capture_place_sw == sw_place_q && sw_proc == sw_proc_q;

  // --------------------------------------------------------------------------
  // Table accesses against bank swaps
  // --------------------------------------------------------------------------

  localparam int unsigned TABLES = 2;

  logic [TABLES-1:0] table_request;
  logic [TABLES-1:0] table_bank;
  logic [TABLES-1:0] table_bank_q;
  logic [TABLES-1:0] table_request_q;
  logic [TABLES-1:0] table_moved;
  logic [TABLES-1:0] table_moved_q;
  logic              table_select;
  logic              table_moved_selected;

  assign table_request = {regs_bottom_table_req.req, regs_gain_table_req.req};
  assign table_bank    = {regs_bottom_table_bank, regs_gain_table_bank};

  // The bank of a table changed after the first cycle of its request
  for (genvar index = 0; index < TABLES; index++) begin : g_table
    assign table_moved[index] = !(table_request[index] && !table_request_q[index]) &&
        (table_moved_q[index] || table_bank[index] != table_bank_q[index]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_bank_q    <= '0;
      table_request_q <= '0;
      table_moved_q   <= '0;
    end else begin
      table_bank_q    <= table_bank;
      table_request_q <= table_request;
      table_moved_q   <= table_request & table_moved;
    end
  end

  assign table_select         = u_regs.u_axil.table_decay_q;
  assign table_moved_selected = table_moved[table_select];

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic k_zero_accept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_zero_accept_q <= 1'b0;
    end else begin
      k_zero_accept_q <= trig_queue_accept && u_trig.k_q == '0 && pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Commit state against its reference
      a_enable : assert (regs_capture_enable == enable_q);
      a_busy : assert (u_regs.u_map.commit_busy_q == busy_q);
      a_pending : assert (regs_capture_commit_pending == pending_q);
      a_pending_busy : assert (!pending_q || busy_q);

      // Step 1 is performed by the accepted trigger with k = 0 while pending
      a_step1_trigger : assert (capture_regs_commit_step1 == k_zero_accept_q);
      a_step1_pending : assert (!capture_regs_commit_step1 || pending_q);

      // The software copy carries the generation that step 1 gives the
      // staged copy
      a_generation : assert (regs_capture_place_sw.gen == staged_place.gen + GEN_W'(1));
    end

    if (started && rst_n && past_valid_q) begin
      // Staged copy: whole software copy at step 1, unchanged otherwise
      a_staged : assert (step1_q ? staged_taken : staged_kept);

      // Active copy: whole staged copy at step 2, unchanged otherwise
      a_active : assert (step2_q ? active_taken : active_kept);

      // Table banks change at step 2 only, and only with a swap pending
      a_gain_bank : assert (regs_gain_table_bank == (gain_bank_q ^ (step2_q && gain_swap_q)));
      a_decay_bank : assert (regs_bottom_table_bank == (decay_bank_q ^ (step2_q && decay_swap_q)));

      // Settings writes are refused from the COMMIT write until step 1
      a_sw_locked : assert (!(pending_past_q && !step1_q) || sw_kept);

      // A shot's placement settings are the whole staged copy of one generation
      a_shot_copy : assert (!copy_check_q || copy_matches);

      // A table read is answered only with a word read while the bank of its
      // table held one value, and a read that met a swap is marked stale
      a_table_read_after_swap : assert (!u_regs.u_axil.table_read_ack || !table_moved_selected);
      a_table_stale :
      assert (u_regs.u_axil.table_stale_q == (u_regs.u_axil.table_req_q &&
                              !u_regs.u_axil.table_we_q && table_moved_selected));
    end
  end

endmodule
