// ============================================================================
// slr_fv_spad_regs.sv : SPAD counters and settings commit
// ============================================================================

// Every input of the register unit is free. Each counter is checked against
// its own value one cycle before, so the induction starts from any count and
// the stop at 2^32 - 1 is proved with every other step.
module slr_fv_spad_regs
  import slr_spad_pkg::*;
  import slr_fv_spad_pkg::*;
#(
    localparam int STRB_W = AXIL_DATA_W / 8
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_awvalid,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [     STRB_W-1:0] s_axil_wstrb,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_bready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_rready,

    // Frame unit, readout, correction and packer
    input logic                frame_regs_cfg_take,
    input spad_frame_status_t  frame_regs_status,
    input spad_frame_counts_t  frame_regs_counts,
    input logic                read_regs_clearing,
    input spad_pileup_counts_t pileup_regs_counts,
    input logic                pack_regs_hist_sent
);

  // verilog_format: off
  localparam int unsigned COUNTERS   = 10;
  localparam int unsigned INC_W      = 8;
  localparam int unsigned FIELD_W    = 11;
  localparam logic [9:0]  WORD_CTRL  = 10'h002;
  localparam int unsigned BIT_COMMIT = 1;
  localparam int unsigned BIT_CLEAR  = 2;
  // verilog_format: on

  logic started;

  slr_fv_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // --------------------------------------------------------------------------
  // Register unit
  // --------------------------------------------------------------------------

  logic                        s_axil_awready;
  logic                        s_axil_wready;
  logic      [            1:0] s_axil_bresp;
  logic                        s_axil_bvalid;
  logic                        s_axil_arready;
  logic      [AXIL_DATA_W-1:0] s_axil_rdata;
  logic      [            1:0] s_axil_rresp;
  logic                        s_axil_rvalid;
  logic                        regs_frame_enable;
  spad_cfg_t                   regs_frame_cfg;

  slr_spad_regs u_regs (.*);

  // --------------------------------------------------------------------------
  // Commit rules
  // --------------------------------------------------------------------------

  // The software copy with its fields at their register widths, so that a
  // value too wide for the settings is seen as written
  logic [FIELD_W-1:0] sw_shots;
  logic [FIELD_W-1:0] sw_num_bins;
  logic               sw_fields_fit;
  logic               sw_legal;

  assign sw_shots      = u_regs.sw_shots_q;
  assign sw_num_bins   = u_regs.sw_num_bins_q;
  assign sw_fields_fit = sw_shots <= FIELD_W'(SHOTS_MAX) && sw_num_bins <= FIELD_W'(BINS_MAX);
  assign sw_legal      = sw_fields_fit && cfg_legal(u_regs.sw_cfg);

  // --------------------------------------------------------------------------
  // Write requests, one cycle back
  // --------------------------------------------------------------------------

  logic      write_ctrl;
  logic      commit_write;
  logic      clear_write;
  logic      commit_q;
  logic      refused_q;
  logic      clear_q;
  spad_cfg_t sw_q;
  spad_cfg_t staged_last_q;
  spad_cfg_t active_last_q;
  spad_cfg_t offered_q;
  spad_cfg_t sampled_q;
  logic      take_q;
  logic      past_q;

  assign write_ctrl   = u_regs.write_go && u_regs.write_word == WORD_CTRL && u_regs.write_strb[0];
  assign commit_write = write_ctrl && u_regs.write_data[BIT_COMMIT];
  assign clear_write  = write_ctrl && u_regs.write_data[BIT_CLEAR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q  <= 1'b0;
      refused_q <= 1'b0;
      clear_q   <= 1'b0;
      take_q    <= 1'b0;
      past_q    <= 1'b0;
    end else begin
      commit_q  <= commit_write && sw_legal;
      refused_q <= commit_write && !sw_legal;
      // A CTRL write with a refused commit is ignored whole
      clear_q   <= clear_write && !(commit_write && !sw_legal);
      take_q    <= frame_regs_cfg_take;
      past_q    <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    sw_q          <= u_regs.sw_cfg;
    staged_last_q <= u_regs.staged_q;
    active_last_q <= u_regs.active_q;
    offered_q     <= regs_frame_cfg;
    sampled_q     <= offered_q;
  end

  // --------------------------------------------------------------------------
  // Counters, one cycle back
  // --------------------------------------------------------------------------

  logic [COUNTERS-1:0][    INC_W-1:0] increment;
  logic [COUNTERS-1:0][    INC_W-1:0] increment_q;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count_q;

  // In the order of the register map
  always_comb begin
    increment[0] = INC_W'(frame_regs_counts.shot);
    increment[1] = INC_W'(frame_regs_counts.dropped_shot);
    increment[2] = INC_W'(frame_regs_counts.framing_errors);
    increment[3] = INC_W'(frame_regs_counts.events_in_gate);
    increment[4] = INC_W'(frame_regs_counts.events_out_gate);
    increment[5] = INC_W'(frame_regs_counts.events_no_shot);
    increment[6] = INC_W'(frame_regs_counts.events_dropped);
    increment[7] = INC_W'(pileup_regs_counts.saturated);
    increment[8] = INC_W'(pileup_regs_counts.full);
    increment[9] = INC_W'(pack_regs_hist_sent);
  end

  assign count = u_regs.counter_q;

  always_ff @(posedge clk) begin
    increment_q <= increment;
    count_q     <= count;
  end

  // A step by the increment that stops at 2^32 - 1, or the increment alone
  // after a clear
  function automatic logic [COUNTER_W-1:0] counted(input logic [COUNTER_W-1:0] previous,
                                                   input logic [INC_W-1:0] step, input logic clear);
    logic [COUNTER_W:0] sum;
    if (clear) begin
      return COUNTER_W'(step);
    end
    sum = {1'b0, previous} + (COUNTER_W + 1)'(step);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    always_ff @(posedge clk) begin
      if (started && rst_n && past_q) begin
        a_counter_step :
        assert (count[counter] == counted(count_q[counter], increment_q[counter], clear_q));
        a_counter_stop : assert (clear_q || count_q[counter] != '1 || count[counter] == '1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Settings offered to the frame unit keep the commit rules
      a_cfg_legal : assert (cfg_legal(regs_frame_cfg));
      h_staged_legal : assert (cfg_legal(u_regs.staged_q));
      h_active_legal : assert (cfg_legal(u_regs.active_q));
      h_offered_legal : assert (cfg_legal(u_regs.offered_q));
    end

    if (started && rst_n && past_q) begin
      // The staged copy takes the whole software copy at a kept commit and
      // changes at no other time, and a refused commit sets COMMIT_ERR
      a_staged : assert (u_regs.staged_q == (commit_q ? sw_q : staged_last_q));
      a_commit_error : assert (!refused_q || u_regs.commit_error_q);

      // The active copy changes only when a histogram opens, to the copy
      // offered in the port cycle of its shot start, two cycles before
      a_active : assert (u_regs.active_q == (take_q ? sampled_q : active_last_q));
    end
  end

endmodule
