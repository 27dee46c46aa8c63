// ============================================================================
// slr_spad_read.sv : bank clear, histogram readout and output credits
// ============================================================================

module slr_spad_read
  import slr_spad_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame unit
    input  spad_hist_desc_t frame_read_desc,
    input  logic            frame_read_desc_valid,
    output logic            read_frame_done,
    output logic            read_frame_init_done,
    output logic            read_regs_clearing,

    // Histogram units
    output spad_word_cmd_t                               read_hist_rd_cmd,
    output spad_word_cmd_t                               read_hist_clr_cmd,
    output logic                                         read_hist_init_clear,
    output logic           [WORD_ADDR_W-1:0]             read_hist_init_word,
    input  logic           [      BEAMS-1:0][WORD_W-1:0] hist_read_data,

    // Correction and packer
    output spad_hist_desc_t read_desc,
    output spad_raw_item_t  read_pileup_item,
    input  logic            pack_read_credit,
    input  logic            pack_read_done
);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  localparam int unsigned CREDIT_W = $clog2(OUT_QUEUE_DEPTH + 1);
  localparam int unsigned SPAN_W = NUM_BINS_W + 1;

  typedef enum logic [2:0] {
    READ_IDLE    = 3'd0,
    READ_HEADER  = 3'd1,
    READ_WORDS   = 3'd2,
    READ_TRAILER = 3'd3,
    READ_DRAIN   = 3'd4
  } read_state_e;

  // Item in flight from the issue to the read data
  typedef struct packed {
    logic              valid;
    spad_item_e        kind;
    logic              guard;
    logic              last;
    logic [BEAM_W-1:0] beam;
  } read_meta_t;

  function automatic logic [BEAM_W-1:0] lowest_beam(input logic [BEAMS-1:0] mask);
    lowest_beam = '0;
    for (int beam = BEAMS - 1; beam >= 0; beam--) begin
      if (mask[beam]) begin
        lowest_beam = BEAM_W'(beam);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Bank clear after reset
  // --------------------------------------------------------------------------

  logic                   clearing_q;
  logic [WORD_ADDR_W-1:0] init_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q  <= 1'b1;
      init_word_q <= '0;
    end else if (clearing_q) begin
      clearing_q  <= (init_word_q != WORD_ADDR_W'(BANK_WORDS - 1));
      init_word_q <= init_word_q + 1'b1;
    end
  end

  assign read_hist_init_clear = clearing_q;
  assign read_hist_init_word  = init_word_q;
  assign read_frame_init_done = !clearing_q;
  assign read_regs_clearing   = clearing_q;

  // --------------------------------------------------------------------------
  // Handover
  // --------------------------------------------------------------------------

  read_state_e                         state_q;
  logic                                busy;
  logic                                take_desc;
  spad_hist_desc_t                     desc_q;

  logic            [       SPAN_W-1:0] handover_guard;
  // Both terms are whole words, so the two low bits of the sum are zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [       SPAN_W-1:0] handover_span;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [SPAN_W-LANE_W-1:0] handover_words;

  assign busy           = (state_q != READ_IDLE);
  assign take_desc      = frame_read_desc_valid && !busy;

  // Words of a beam, guard words first
  assign handover_guard = SPAN_W'(guard_bins(frame_read_desc.cfg));
  assign handover_span  = SPAN_W'(frame_read_desc.cfg.num_bins) + handover_guard;
  assign handover_words = handover_span[SPAN_W-1:LANE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= '0;
    end else if (take_desc) begin
      desc_q <= frame_read_desc;
    end
  end

  assign read_desc = desc_q;

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------

  logic [CREDIT_W-1:0] credit_q;
  logic                credit_ok;
  logic                credit_take;

  // A credit returned in this cycle can be taken at once
  assign credit_ok = (credit_q != '0) || pack_read_credit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(OUT_QUEUE_DEPTH);
    end else if (credit_take != pack_read_credit) begin
      credit_q <= credit_take ? credit_q - 1'b1 : credit_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Walk of beams and words
  // --------------------------------------------------------------------------

  logic           [     BEAM_W-1:0] beam_q;
  logic           [      BEAMS-1:0] beams_left_q;
  logic           [WORD_ADDR_W-1:0] word_q;
  logic           [WORD_ADDR_W-1:0] last_word_q;
  logic           [WORD_ADDR_W-1:0] guard_words_q;
  logic                             pair_second_q;
  logic                             pack_done_q;

  logic                             word_guard;
  logic                             word_credit;
  logic                             word_final;
  logic                             issue_header;
  logic                             issue_word;
  logic                             issue_trailer;
  logic                             issue;
  logic                             hist_final;
  logic                             drained;

  read_meta_t                       meta_s1;
  read_meta_t                       meta_s2;
  read_meta_t                       meta_s3;
  spad_word_cmd_t                   rd_cmd_s1;
  spad_word_cmd_t                   clr_cmd_s2;
  read_state_e                      state_next;

  // Guard words and the second word of an output pair take no credit
  assign word_guard    = (word_q < guard_words_q);
  assign word_credit   = !word_guard && !pair_second_q;
  assign word_final    = (word_q == last_word_q);

  assign issue_header  = (state_q == READ_HEADER) && credit_ok;
  assign issue_word    = (state_q == READ_WORDS) && (credit_ok || !word_credit);
  assign issue_trailer = (state_q == READ_TRAILER) && credit_ok;
  assign issue         = issue_header || issue_word || issue_trailer;
  assign credit_take   = issue_header || issue_trailer || (issue_word && word_credit);
  assign hist_final    = (beams_left_q == '0);

  // The last clear has been sent once no read or clear is in flight
  assign drained       = !rd_cmd_s1.valid && !clr_cmd_s2.valid;

  always_comb begin
    state_next = state_q;
    case (state_q)
      READ_IDLE: begin
        if (take_desc) begin
          state_next = READ_HEADER;
        end
      end
      READ_HEADER: begin
        if (issue_header) begin
          state_next = READ_WORDS;
        end
      end
      READ_WORDS: begin
        if (issue_word && word_final) begin
          state_next = READ_TRAILER;
        end
      end
      READ_TRAILER: begin
        if (issue_trailer) begin
          state_next = hist_final ? READ_DRAIN : READ_HEADER;
        end
      end
      READ_DRAIN: begin
        if (pack_done_q && drained) begin
          state_next = READ_IDLE;
        end
      end
      default: begin
        state_next = READ_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= READ_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // Beam order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_q       <= '0;
      beams_left_q <= '0;
    end else if (take_desc) begin
      beam_q       <= lowest_beam(frame_read_desc.cfg.beam_mask);
      beams_left_q <= frame_read_desc.cfg.beam_mask & (frame_read_desc.cfg.beam_mask - 1'b1);
    end else if (issue_trailer && !hist_final) begin
      beam_q       <= lowest_beam(beams_left_q);
      beams_left_q <= beams_left_q & (beams_left_q - 1'b1);
    end
  end

  // Word span of the histogram
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_word_q   <= '0;
      guard_words_q <= '0;
    end else if (take_desc) begin
      last_word_q   <= WORD_ADDR_W'(handover_words - 1'b1);
      guard_words_q <= WORD_ADDR_W'(handover_guard[SPAN_W-1:LANE_W]);
    end
  end

  // Word address and output pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q        <= '0;
      pair_second_q <= 1'b0;
    end else if (issue_header) begin
      word_q        <= '0;
      pair_second_q <= 1'b0;
    end else if (issue_word) begin
      word_q        <= word_q + 1'b1;
      pair_second_q <= pair_second_q ^ !word_guard;
    end
  end

  // Packer has taken the last trailer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_done_q <= 1'b0;
    end else if (!busy) begin
      pack_done_q <= 1'b0;
    end else if (pack_read_done) begin
      pack_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_frame_done <= 1'b0;
    end else begin
      read_frame_done <= (state_q == READ_DRAIN) && pack_done_q && drained;
    end
  end

  // --------------------------------------------------------------------------
  // Read and clear commands
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cmd_s1  <= '0;
      clr_cmd_s2 <= '0;
    end else begin
      rd_cmd_s1.valid <= issue_word;
      rd_cmd_s1.beam  <= beam_q;
      rd_cmd_s1.bank  <= desc_q.bank;
      rd_cmd_s1.word  <= word_q;
      clr_cmd_s2      <= rd_cmd_s1;
    end
  end

  assign read_hist_rd_cmd  = rd_cmd_s1;
  assign read_hist_clr_cmd = clr_cmd_s2;

  // --------------------------------------------------------------------------
  // Item pipeline
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_s1 <= '0;
      meta_s2 <= '0;
      meta_s3 <= '0;
    end else begin
      meta_s1.valid <= issue;
      meta_s1.kind  <= issue_header ? ITEM_HEADER : (issue_word ? ITEM_WORD : ITEM_TRAILER);
      meta_s1.guard <= issue_word && word_guard;
      meta_s1.last  <= issue_trailer && hist_final;
      meta_s1.beam  <= beam_q;
      meta_s2       <= meta_s1;
      meta_s3       <= meta_s2;
    end
  end

  // Read data select, registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pileup_item <= '0;
    end else begin
      read_pileup_item.valid <= meta_s3.valid;
      if (meta_s3.valid) begin
        read_pileup_item.kind   <= meta_s3.kind;
        read_pileup_item.guard  <= meta_s3.guard;
        read_pileup_item.last   <= meta_s3.last;
        read_pileup_item.beam   <= meta_s3.beam;
        read_pileup_item.counts <= (meta_s3.kind == ITEM_WORD) ? hist_read_data[meta_s3.beam] : '0;
      end
    end
  end

endmodule
