// ============================================================================
// slr_spad_regs.sv : SPAD register port, settings, commit and counters
// ============================================================================

module slr_spad_regs
  import slr_spad_pkg::*;
#(
    localparam int STRB_W = AXIL_DATA_W / 8
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [     STRB_W-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Frame unit
    output logic               regs_frame_enable,
    output spad_cfg_t          regs_frame_cfg,
    input  logic               frame_regs_cfg_take,
    input  spad_frame_status_t frame_regs_status,
    input  spad_frame_counts_t frame_regs_counts,

    // Readout, correction and packer
    input logic                read_regs_clearing,
    input spad_pileup_counts_t pileup_regs_counts,
    input logic                pack_regs_hist_sent
);

  // --------------------------------------------------------------------------
  // Register words
  // --------------------------------------------------------------------------

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned REG_WORD_W = AXIL_ADDR_W - WORD_LSB;

  // verilog_format: off
  localparam logic [REG_WORD_W-1:0] WORD_ID         = REG_WORD_W'('h000 >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_BUILD      = REG_WORD_W'('h004 >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_CTRL       = REG_WORD_W'('h008 >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_STATUS     = REG_WORD_W'('h00C >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_SEQ_NEXT   = REG_WORD_W'('h010 >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_RELEASE    = REG_WORD_W'('h014 >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_SHOTS      = REG_WORD_W'('h100 >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_NUM_BINS   = REG_WORD_W'('h104 >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_BIN_SHIFT  = REG_WORD_W'('h108 >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_MODE       = REG_WORD_W'('h10C >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_DEAD_BINS  = REG_WORD_W'('h110 >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_BEAM_MASK  = REG_WORD_W'('h114 >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_GATE_START = REG_WORD_W'('h140 >> WORD_LSB);
  localparam logic [REG_WORD_W-1:0] WORD_COUNTERS   = REG_WORD_W'('h200 >> WORD_LSB);
  // verilog_format: on

  localparam int unsigned FIELD_BINS_W = 11;
  localparam int unsigned FIELD_SHOTS_W = 11;

  typedef enum int unsigned {
    CNT_SHOTS,
    CNT_DROPPED_SHOTS,
    CNT_FRAMING,
    CNT_EVENTS_IN,
    CNT_EVENTS_OUT,
    CNT_EVENTS_NO_SHOT,
    CNT_EVENTS_DROPPED,
    CNT_SATURATED_BINS,
    CNT_FULL_BINS,
    CNT_HISTOGRAMS,
    CNT_NUMBER
  } counter_e;

  localparam int unsigned COUNTERS = CNT_NUMBER;
  localparam int unsigned COUNTER_SLOTS = 2 ** $clog2(COUNTERS);
  localparam int unsigned INC_W = 8;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  function automatic logic [AXIL_DATA_W-1:0] byte_merge(input logic [AXIL_DATA_W-1:0] old_value,
                                                        input logic [AXIL_DATA_W-1:0] new_value,
                                                        input logic [STRB_W-1:0] strb);
    logic [AXIL_DATA_W-1:0] merged;
    for (int lane = 0; lane < STRB_W; lane++) begin
      merged[8*lane+:8] = strb[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  // --------------------------------------------------------------------------
  // Write address and data
  // --------------------------------------------------------------------------

  logic                   aw_held_q;
  logic                   w_held_q;
  logic [     REG_WORD_W-1:0] aw_word_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [     STRB_W-1:0] w_strb_q;
  logic                   b_valid_q;
  logic [            1:0] b_resp_q;

  logic                   aw_take;
  logic                   w_take;
  logic                   write_go;
  logic [     REG_WORD_W-1:0] write_word;
  logic [AXIL_DATA_W-1:0] write_data;
  logic [     STRB_W-1:0] write_strb;
  logic                   write_ok;

  // A write is in progress from its second half until its response is taken
  assign s_axil_awready = rst_n && !aw_held_q && !b_valid_q;
  assign s_axil_wready  = rst_n && !w_held_q && !b_valid_q;

  assign aw_take        = s_axil_awvalid && s_axil_awready;
  assign w_take         = s_axil_wvalid && s_axil_wready;
  assign write_go       = (aw_held_q || aw_take) && (w_held_q || w_take);

  assign write_word     = aw_held_q ? aw_word_q : s_axil_awaddr[WORD_LSB+:REG_WORD_W];
  assign write_data     = w_held_q ? w_data_q : s_axil_wdata;
  assign write_strb     = w_held_q ? w_strb_q : s_axil_wstrb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else if (aw_take || write_go) begin
      aw_held_q <= !write_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
    end else if (w_take || write_go) begin
      w_held_q <= !write_go;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_word_q <= s_axil_awaddr[WORD_LSB+:REG_WORD_W];
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // --------------------------------------------------------------------------
  // Software copy
  // --------------------------------------------------------------------------

  logic                                 enable_q;
  logic [ FIELD_SHOTS_W-1:0]            sw_shots_q;
  logic [  FIELD_BINS_W-1:0]            sw_num_bins_q;
  logic [       SHIFT_W-1:0]            sw_bin_shift_q;
  logic [               1:0]            sw_mode_q;
  logic [        DEAD_W-1:0]            sw_dead_bins_q;
  logic [         BEAMS-1:0]            sw_beam_mask_q;
  logic [         BEAMS-1:0][CODE_W-1:0] sw_gate_start_q;

  logic                                 write_ctrl;
  logic                                 write_status;
  logic                                 write_setting;
  logic                                 write_gate_start;
  logic [        BEAM_W-1:0]            write_beam;
  logic [AXIL_DATA_W-1:0]               write_merged;
  logic                                 commit_request;
  logic                                 commit_legal;
  logic                                 clear_request;

  assign write_ctrl = write_word == WORD_CTRL;
  assign write_status = write_word == WORD_STATUS;
  assign write_gate_start = write_word >= WORD_GATE_START &&
                            write_word < WORD_GATE_START + REG_WORD_W'(BEAMS);
  assign write_beam = BEAM_W'(write_word - WORD_GATE_START);
  assign write_setting = write_word inside {WORD_SHOTS, WORD_NUM_BINS, WORD_BIN_SHIFT, WORD_MODE,
                                            WORD_DEAD_BINS, WORD_BEAM_MASK} || write_gate_start;

  // Control bits act on the written value, read-back values on the merge
  always_comb begin
    write_merged = '0;
    case (1'b1)
      write_word == WORD_SHOTS: write_merged = byte_merge(32'(sw_shots_q), write_data, write_strb);
      write_word == WORD_NUM_BINS:
      write_merged = byte_merge(32'(sw_num_bins_q), write_data, write_strb);
      write_word == WORD_BIN_SHIFT:
      write_merged = byte_merge(32'(sw_bin_shift_q), write_data, write_strb);
      write_word == WORD_MODE: write_merged = byte_merge(32'(sw_mode_q), write_data, write_strb);
      write_word == WORD_DEAD_BINS:
      write_merged = byte_merge(32'(sw_dead_bins_q), write_data, write_strb);
      write_word == WORD_BEAM_MASK:
      write_merged = byte_merge(32'(sw_beam_mask_q), write_data, write_strb);
      write_gate_start:
      write_merged = byte_merge(32'(sw_gate_start_q[write_beam]), write_data, write_strb);
      default: write_merged = byte_merge(32'(enable_q), write_data, write_strb);
    endcase
  end

  assign commit_request = write_ctrl && write_strb[0] && write_data[1];
  assign clear_request  = write_ctrl && write_strb[0] && write_data[2];
  assign write_ok = write_setting || write_status || (write_ctrl && (!commit_request || commit_legal));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (write_go && write_ctrl && write_ok) begin
      enable_q <= write_merged[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_shots_q     <= FIELD_SHOTS_W'(1);
      sw_num_bins_q  <= FIELD_BINS_W'(BINS_MAX);
      sw_bin_shift_q <= '0;
      sw_mode_q      <= MODE_RAW;
      sw_dead_bins_q <= DEAD_W'(1);
      sw_beam_mask_q <= '1;
    end else if (write_go) begin
      if (write_word == WORD_SHOTS) begin
        sw_shots_q <= write_merged[FIELD_SHOTS_W-1:0];
      end
      if (write_word == WORD_NUM_BINS) begin
        sw_num_bins_q <= write_merged[FIELD_BINS_W-1:0];
      end
      if (write_word == WORD_BIN_SHIFT) begin
        sw_bin_shift_q <= write_merged[SHIFT_W-1:0];
      end
      if (write_word == WORD_MODE) begin
        sw_mode_q <= write_merged[1:0];
      end
      if (write_word == WORD_DEAD_BINS) begin
        sw_dead_bins_q <= write_merged[DEAD_W-1:0];
      end
      if (write_word == WORD_BEAM_MASK) begin
        sw_beam_mask_q <= write_merged[BEAMS-1:0];
      end
    end
  end

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_gate_start
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sw_gate_start_q[beam] <= '0;
      end else if (write_go && write_gate_start && write_beam == BEAM_W'(beam)) begin
        sw_gate_start_q[beam] <= write_merged[CODE_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Commit rules
  // --------------------------------------------------------------------------

  logic [FIELD_BINS_W+1:0] sw_guard;
  logic                    shots_legal;
  logic                    bins_legal;
  logic                    mode_legal;
  logic                    dead_legal;

  logic [FIELD_BINS_W+1:0] sw_dead_sum;

  // DEAD_BINS rounded up to a whole word
  assign sw_dead_sum = (FIELD_BINS_W + 2)'(sw_dead_bins_q) + (FIELD_BINS_W + 2)'(WORD_BINS - 1);
  assign sw_guard = {sw_dead_sum[FIELD_BINS_W+1:LANE_W], LANE_W'(0)};
  assign shots_legal = sw_shots_q != '0 && sw_shots_q <= FIELD_SHOTS_W'(SHOTS_MAX);
  assign bins_legal = sw_num_bins_q[2:0] == 3'b000 && sw_num_bins_q >= FIELD_BINS_W'(BINS_MIN) &&
                      sw_num_bins_q <= FIELD_BINS_W'(BINS_MAX);
  assign mode_legal = sw_mode_q != 2'd3;
  assign dead_legal = sw_mode_q != MODE_DEAD ||
                      (sw_dead_bins_q != '0 &&
                       {2'b0, sw_num_bins_q} + sw_guard <= (FIELD_BINS_W + 2)'(BINS_MAX));
  assign commit_legal = shots_legal && bins_legal && mode_legal && dead_legal &&
                        sw_beam_mask_q != '0;

  // --------------------------------------------------------------------------
  // Staged and active copies
  // --------------------------------------------------------------------------

  spad_cfg_t staged_q;
  spad_cfg_t active_q;
  spad_cfg_t sw_cfg;
  spad_cfg_t default_cfg;
  spad_cfg_t offered_q;
  logic      pending_q;
  logic      commit_error_q;
  logic      commit_go;
  logic      commit_go_q;

  always_comb begin
    sw_cfg            = '0;
    sw_cfg.gate_start = sw_gate_start_q;
    sw_cfg.beam_mask  = sw_beam_mask_q;
    sw_cfg.mode       = spad_mode_e'(sw_mode_q);
    sw_cfg.dead_bins  = sw_dead_bins_q;
    sw_cfg.bin_shift  = sw_bin_shift_q;
    sw_cfg.num_bins   = NUM_BINS_W'(sw_num_bins_q);
    sw_cfg.shots      = SHOTS_W'(sw_shots_q);
  end

  always_comb begin
    default_cfg           = '0;
    default_cfg.beam_mask = '1;
    default_cfg.mode      = MODE_RAW;
    default_cfg.dead_bins = DEAD_W'(1);
    default_cfg.num_bins  = NUM_BINS_W'(BINS_MAX);
    default_cfg.shots     = SHOTS_W'(1);
  end

  assign commit_go = write_go && commit_request && commit_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q <= default_cfg;
    end else if (commit_go) begin
      staged_q <= sw_cfg;
    end
  end

  // The frame unit samples regs_frame_cfg in the port cycle of the opening
  // shot start and takes it one cycle later. The active copy loads what was
  // offered in that cycle, and a commit that went through in that same cycle
  // stays pending, because the histogram holds the copy from before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q   <= default_cfg;
      commit_go_q <= 1'b0;
    end else begin
      offered_q   <= regs_frame_cfg;
      commit_go_q <= commit_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= default_cfg;
    end else if (frame_regs_cfg_take) begin
      active_q <= offered_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (commit_go || frame_regs_cfg_take) begin
      pending_q <= commit_go || commit_go_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_error_q <= 1'b0;
    end else if (write_go && commit_request && !commit_legal) begin
      commit_error_q <= 1'b1;
    end else if (write_go && write_status && write_strb[0] && write_data[1]) begin
      commit_error_q <= 1'b0;
    end
  end

  assign regs_frame_enable = enable_q;
  assign regs_frame_cfg    = pending_q ? staged_q : active_q;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  logic [COUNTERS-1:0][   INC_W-1:0] counter_inc;
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_q;
  logic                               counter_clear;

  always_comb begin
    counter_inc                     = '0;
    counter_inc[CNT_SHOTS]          = INC_W'(frame_regs_counts.shot);
    counter_inc[CNT_DROPPED_SHOTS]  = INC_W'(frame_regs_counts.dropped_shot);
    counter_inc[CNT_FRAMING]        = INC_W'(frame_regs_counts.framing_errors);
    counter_inc[CNT_EVENTS_IN]      = INC_W'(frame_regs_counts.events_in_gate);
    counter_inc[CNT_EVENTS_OUT]     = INC_W'(frame_regs_counts.events_out_gate);
    counter_inc[CNT_EVENTS_NO_SHOT] = INC_W'(frame_regs_counts.events_no_shot);
    counter_inc[CNT_EVENTS_DROPPED] = INC_W'(frame_regs_counts.events_dropped);
    counter_inc[CNT_SATURATED_BINS] = INC_W'(pileup_regs_counts.saturated);
    counter_inc[CNT_FULL_BINS]      = INC_W'(pileup_regs_counts.full);
    counter_inc[CNT_HISTOGRAMS]     = INC_W'(pack_regs_hist_sent);
  end

  assign counter_clear = write_go && clear_request && write_ok;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    logic [COUNTER_W:0] counter_sum;

    assign counter_sum = {1'b0, counter_q[counter]} + (COUNTER_W + 1)'(counter_inc[counter]);

    // An increment in the clearing cycle is counted after the clear
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[counter] <= '0;
      end else if (counter_clear) begin
        counter_q[counter] <= COUNTER_W'(counter_inc[counter]);
      end else if (counter_inc[counter] != '0) begin
        counter_q[counter] <= counter_sum[COUNTER_W] ? '1 : counter_sum[COUNTER_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write response
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (write_go || s_axil_bready) begin
      b_valid_q <= write_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_resp_q <= RESP_OKAY;
    end else if (write_go) begin
      b_resp_q <= write_ok ? RESP_OKAY : RESP_SLVERR;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp  = b_resp_q;

  // --------------------------------------------------------------------------
  // Read
  // --------------------------------------------------------------------------

  logic                   r_valid_q;
  logic [AXIL_DATA_W-1:0] r_data_q;
  logic [            1:0] r_resp_q;

  logic                   ar_take;
  logic [     REG_WORD_W-1:0] read_word;
  logic [AXIL_DATA_W-1:0] read_data;
  logic                   read_ok;
  logic [$clog2(COUNTERS)-1:0] read_counter;
  logic [COUNTER_SLOTS-1:0][COUNTER_W-1:0] counter_slots;
  logic [         BEAM_W-1:0] read_beam;

  assign s_axil_arready = rst_n && !r_valid_q;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign read_word = s_axil_araddr[WORD_LSB+:REG_WORD_W];
  assign read_counter = $clog2(COUNTERS)'(read_word - WORD_COUNTERS);

  // The select reads zero past the last counter
  assign counter_slots = (COUNTER_SLOTS * COUNTER_W)'(counter_q);
  assign read_beam = BEAM_W'(read_word - WORD_GATE_START);

  always_comb begin
    read_data = '0;
    read_ok   = 1'b1;
    if (read_word >= WORD_GATE_START && read_word < WORD_GATE_START + REG_WORD_W'(BEAMS)) begin
      read_data = 32'(sw_gate_start_q[read_beam]);
    end else if (read_word >= WORD_COUNTERS && read_word < WORD_COUNTERS + REG_WORD_W'(COUNTERS)) begin
      read_data = counter_slots[read_counter];
    end else begin
      case (read_word)
        WORD_ID:        read_data = SPAD_ID;
        WORD_BUILD:     read_data = {8'd0, 8'($clog2(SHOTS_MAX)), 8'(BIN_W), 8'(BEAMS)};
        WORD_CTRL:      read_data = 32'(enable_q);
        WORD_STATUS:
        read_data = {
          25'd0,
          frame_regs_status.readout_busy,
          frame_regs_status.hist_waiting,
          frame_regs_status.hist_open,
          frame_regs_status.shot_open,
          read_regs_clearing,
          commit_error_q,
          pending_q
        };
        WORD_SEQ_NEXT:  read_data = frame_regs_status.seq_next;
        WORD_RELEASE:   read_data = {16'd0, RELEASE_MAJOR, RELEASE_MINOR};
        WORD_SHOTS:     read_data = 32'(sw_shots_q);
        WORD_NUM_BINS:  read_data = 32'(sw_num_bins_q);
        WORD_BIN_SHIFT: read_data = 32'(sw_bin_shift_q);
        WORD_MODE:      read_data = 32'(sw_mode_q);
        WORD_DEAD_BINS: read_data = 32'(sw_dead_bins_q);
        WORD_BEAM_MASK: read_data = 32'(sw_beam_mask_q);
        default:        read_ok = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (ar_take || s_axil_rready) begin
      r_valid_q <= ar_take;
    end
  end

  // Unmapped addresses read 0 with SLVERR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_data_q <= '0;
      r_resp_q <= RESP_OKAY;
    end else if (ar_take) begin
      r_data_q <= read_ok ? read_data : '0;
      r_resp_q <= read_ok ? RESP_OKAY : RESP_SLVERR;
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata  = r_data_q;
  assign s_axil_rresp  = r_resp_q;

  // --------------------------------------------------------------------------
  // Unused bits
  // --------------------------------------------------------------------------

  // Byte lanes within a word are selected by WSTRB, so address bits 1:0 are
  // not decoded, and no setting is wider than 16 bits
  logic unused_bits;
  assign unused_bits = &{
    1'b0,
    s_axil_awaddr[WORD_LSB-1:0],
    s_axil_araddr[WORD_LSB-1:0],
    write_merged[AXIL_DATA_W-1:CODE_W],
    sw_dead_sum[LANE_W-1:0]
  };

endmodule
