// ============================================================================
// slr_spad_read_chk.sv : bound assertions for slr_spad_read
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */
// The checker takes whole structs of the unit and reads some fields only
/* verilator lint_off UNUSEDSIGNAL */

module slr_spad_read_chk
  import slr_spad_pkg::*;
#(
    localparam int unsigned CREDIT_W = $clog2(OUT_QUEUE_DEPTH + 1)
) (
    input logic                              clk,
    input logic                              rst_n,
    input spad_hist_desc_t                   frame_read_desc,
    input logic                              frame_read_desc_valid,
    input logic                              read_frame_done,
    input logic                              read_frame_init_done,
    input logic                              read_regs_clearing,
    input spad_word_cmd_t                    read_hist_rd_cmd,
    input spad_word_cmd_t                    read_hist_clr_cmd,
    input logic                              read_hist_init_clear,
    input logic            [WORD_ADDR_W-1:0] read_hist_init_word,
    input spad_hist_desc_t                   read_desc,
    input spad_raw_item_t                    read_pileup_item,
    input logic                              pack_read_credit,
    input logic                              pack_read_done,
    input logic                              busy,
    input logic            [   CREDIT_W-1:0] credit_q,
    input logic                              credit_take,
    input logic            [WORD_ADDR_W-1:0] last_word_q
);

  // --------------------------------------------------------------------------
  // Checker state
  // --------------------------------------------------------------------------

  int unsigned                 since_reset_q;
  logic                        pack_done_seen_q;
  logic                        in_packet_q;
  logic                        beam_seen_q;
  logic           [BEAM_W-1:0] beam_prev_q;
  logic                        final_sent_q;
  spad_word_cmd_t              last_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= 0;
    end else if (since_reset_q < BANK_WORDS + 1) begin
      since_reset_q <= since_reset_q + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_done_seen_q <= 1'b0;
    end else if (read_frame_done) begin
      pack_done_seen_q <= 1'b0;
    end else if (pack_read_done) begin
      pack_done_seen_q <= 1'b1;
    end
  end

  // Last word read of the histogram under readout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_read_q <= '0;
    end else if (frame_read_desc_valid) begin
      last_read_q <= '0;
    end else if (read_hist_rd_cmd.valid) begin
      last_read_q <= read_hist_rd_cmd;
    end
  end

  // Item sequence of the histogram under readout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q  <= 1'b0;
      beam_seen_q  <= 1'b0;
      beam_prev_q  <= '0;
      final_sent_q <= 1'b0;
    end else if (frame_read_desc_valid) begin
      in_packet_q  <= 1'b0;
      beam_seen_q  <= 1'b0;
      final_sent_q <= 1'b0;
    end else if (read_pileup_item.valid) begin
      if (read_pileup_item.kind == ITEM_HEADER) begin
        in_packet_q <= 1'b1;
        beam_seen_q <= 1'b1;
        beam_prev_q <= read_pileup_item.beam;
      end else if (read_pileup_item.kind == ITEM_TRAILER) begin
        in_packet_q  <= 1'b0;
        final_sent_q <= read_pileup_item.last;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Clear after reset
  // --------------------------------------------------------------------------

  a_init_clear_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hist_init_clear == (since_reset_q < BANK_WORDS))
  else $error("slr_spad_read: bank clear not active exactly %0d cycles after reset", BANK_WORDS);

  a_init_clear_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hist_init_clear |-> int'(read_hist_init_word) == since_reset_q)
  else
    $error(
        "slr_spad_read: bank clear at word %0d in cycle %0d", read_hist_init_word, since_reset_q
    );

  a_init_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_regs_clearing == read_hist_init_clear && read_frame_init_done == !read_hist_init_clear)
  else $error("slr_spad_read: clearing status disagrees with the bank clear");

  a_init_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hist_init_clear |-> !busy && !read_hist_rd_cmd.valid && !read_hist_clr_cmd.valid)
  else $error("slr_spad_read: readout during the bank clear");

  // --------------------------------------------------------------------------
  // Handover and descriptor
  // --------------------------------------------------------------------------

  a_handover_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_read_desc_valid |-> !busy && read_frame_init_done)
  else $error("slr_spad_read: histogram handed over while the readout is busy or clearing");

  a_handover_beams :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_read_desc_valid |-> frame_read_desc.cfg.beam_mask != '0)
  else $error("slr_spad_read: histogram handed over with no beam enabled");

  a_desc_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_read_desc_valid |=> busy && read_desc == $past(
      frame_read_desc
  ))
  else $error("slr_spad_read: handed descriptor not taken");

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_read_desc_valid |=> $stable(
      read_desc
  ))
  else $error("slr_spad_read: descriptor changed outside a handover");

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(credit_q) <= OUT_QUEUE_DEPTH)
  else $error("slr_spad_read: %0d credits above the queue depth", credit_q);

  a_credit_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_take |-> credit_q != '0 || pack_read_credit)
  else $error("slr_spad_read: item issued without a credit");

  a_credit_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_read_credit |-> int'(credit_q) < OUT_QUEUE_DEPTH)
  else $error("slr_spad_read: credit returned with every credit held");

  a_credit_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> int'(credit_q) == int'($past(
      credit_q
  )) + int'($past(
      pack_read_credit
  )) - int'($past(
      credit_take
  )))
  else $error("slr_spad_read: credits stepped wrongly to %0d", credit_q);

  // --------------------------------------------------------------------------
  // Reads and clears
  // --------------------------------------------------------------------------

  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hist_rd_cmd.valid |-> busy && read_hist_rd_cmd.bank == read_desc.bank &&
      read_desc.cfg.beam_mask[read_hist_rd_cmd.beam] && read_hist_rd_cmd.word <= last_word_q)
  else
    $error(
        "slr_spad_read: read of beam %0d bank %0d word %0d outside the readout",
        read_hist_rd_cmd.beam,
        read_hist_rd_cmd.bank,
        read_hist_rd_cmd.word
    );

  a_clear_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hist_clr_cmd.valid |-> busy && read_hist_clr_cmd.bank == read_desc.bank &&
      read_desc.cfg.beam_mask[read_hist_clr_cmd.beam] && read_hist_clr_cmd.word <= last_word_q)
  else
    $error(
        "slr_spad_read: clear of beam %0d bank %0d word %0d outside the readout",
        read_hist_clr_cmd.beam,
        read_hist_clr_cmd.bank,
        read_hist_clr_cmd.word
    );

  a_clear_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_hist_clr_cmd.valid |-> $past(
      read_hist_rd_cmd
  ) == read_hist_clr_cmd)
  else $error("slr_spad_read: clear of a word not read in the cycle before");

  a_read_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hist_rd_cmd.valid && read_hist_clr_cmd.valid |->
      read_hist_rd_cmd.beam != read_hist_clr_cmd.beam ||
      read_hist_rd_cmd.word != read_hist_clr_cmd.word)
  else $error("slr_spad_read: read and clear of one word in one cycle");

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hist_rd_cmd.valid && read_hist_rd_cmd.word != '0 |->
      last_read_q.valid && last_read_q.beam == read_hist_rd_cmd.beam &&
      last_read_q.word + 1'b1 == read_hist_rd_cmd.word)
  else
    $error(
        "slr_spad_read: read of beam %0d word %0d out of order",
        read_hist_rd_cmd.beam,
        read_hist_rd_cmd.word
    );

  a_read_beam_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hist_rd_cmd.valid && read_hist_rd_cmd.word == '0 |->
      !last_read_q.valid || (last_read_q.beam < read_hist_rd_cmd.beam &&
      last_read_q.word == last_word_q))
  else
    $error(
        "slr_spad_read: beam %0d started before the previous beam was read whole",
        read_hist_rd_cmd.beam
    );

  // --------------------------------------------------------------------------
  // Items
  // --------------------------------------------------------------------------

  a_item_beam :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pileup_item.valid |-> read_desc.cfg.beam_mask[read_pileup_item.beam])
  else $error("slr_spad_read: item of disabled beam %0d", read_pileup_item.beam);

  a_item_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pileup_item.valid && read_pileup_item.kind == ITEM_HEADER |->
      !in_packet_q && !final_sent_q && (!beam_seen_q || read_pileup_item.beam > beam_prev_q))
  else $error("slr_spad_read: header of beam %0d out of order", read_pileup_item.beam);

  a_item_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pileup_item.valid && read_pileup_item.kind != ITEM_HEADER |->
      in_packet_q && read_pileup_item.beam == beam_prev_q)
  else $error("slr_spad_read: word or trailer outside the packet of its beam");

  a_item_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pileup_item.valid |->
      read_pileup_item.kind inside {ITEM_HEADER, ITEM_WORD, ITEM_TRAILER})
  else $error("slr_spad_read: item of unknown kind");

  a_item_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pileup_item.valid && read_pileup_item.last |-> read_pileup_item.kind == ITEM_TRAILER)
  else $error("slr_spad_read: last flag on an item that is not a trailer");

  a_item_guard :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pileup_item.valid && read_pileup_item.guard |-> read_pileup_item.kind == ITEM_WORD)
  else $error("slr_spad_read: guard flag on an item that is not a word");

  // --------------------------------------------------------------------------
  // Bank release
  // --------------------------------------------------------------------------

  a_done_after_pack :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_frame_done |-> pack_done_seen_q && final_sent_q)
  else $error("slr_spad_read: bank freed before the last trailer entered the queue");

  a_done_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_frame_done |-> !read_hist_rd_cmd.valid && !read_hist_clr_cmd.valid)
  else $error("slr_spad_read: bank freed with a read or clear in flight");

  a_done_frees :
  assert property (@(posedge clk) disable iff (!rst_n) read_frame_done |-> !busy)
  else $error("slr_spad_read: bank freed while the readout is busy");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  c_credits_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) busy && credit_q == '0);

  c_credit_taken_on_return :
  cover property (@(posedge clk) disable iff (!rst_n)
      credit_take && credit_q == '0 && pack_read_credit);

  c_guard_word :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_pileup_item.valid && read_pileup_item.guard);

  c_beams_skipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_read_desc_valid && frame_read_desc.cfg.beam_mask != '1);

  c_handover_after_done :
  cover property (@(posedge clk) disable iff (!rst_n) frame_read_desc_valid && $past(
      read_frame_done
  ));

endmodule

bind slr_spad_read slr_spad_read_chk u_slr_spad_read_chk (.*);

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */
