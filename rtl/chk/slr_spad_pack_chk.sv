// ============================================================================
// slr_spad_pack_chk.sv : bound assertions for slr_spad_pack
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */
// The checker takes whole structs of the unit and reads some fields only
/* verilator lint_off UNUSEDSIGNAL */

module slr_spad_pack_chk
  import slr_spad_pkg::*;
#(
    parameter  int unsigned QUEUE_SLICES  = 2,
    localparam int unsigned QUEUE_COUNT_W = $clog2(OUT_QUEUE_DEPTH + 1)
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input spad_hist_desc_t                                        read_desc,
    input spad_corr_item_t                                        pileup_pack_item,
    input logic                                                   pack_read_credit,
    input logic                                                   pack_read_done,
    input logic                                                   pack_regs_hist_sent,
    input logic                                                   m_hist_tvalid,
    input logic                                                   m_hist_tready,
    input logic            [  HIST_DATA_W-1:0]                    m_hist_tdata,
    input logic                                                   m_hist_tlast,
    input logic                                                   pair_open_q,
    input logic                                                   queue_push,
    input logic                                                   queue_full,
    input logic            [QUEUE_COUNT_W-1:0]                    queue_count,
    input logic                                                   beat_last_q,
    input logic                                                   beat_final_q,
    input logic                                                   queue_empty,
    input logic            [ QUEUE_SLICES-1:0]                    slice_empty,
    input logic            [ QUEUE_SLICES-1:0][QUEUE_COUNT_W-1:0] slice_count
);

  // --------------------------------------------------------------------------
  // Checker state
  // --------------------------------------------------------------------------

  logic                     item_valid;
  logic                     port_take;
  logic                     in_packet_q;
  logic        [BEAM_W-1:0] item_beam_q;
  int unsigned              words_q;
  logic                     port_in_packet_q;
  logic        [       3:0] port_beam_q;

  // Reset check armed after the first clock edge
  logic                     armed;

  assign item_valid = pileup_pack_item.valid;
  assign port_take  = m_hist_tvalid && m_hist_tready;

  initial begin
    armed = 1'b0;
    @(posedge clk);
    armed = 1'b1;
  end

  // Packet of corrected items
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      item_beam_q <= '0;
      words_q     <= 0;
    end else if (item_valid) begin
      if (pileup_pack_item.kind == ITEM_HEADER) begin
        in_packet_q <= 1'b1;
        item_beam_q <= pileup_pack_item.beam;
        words_q     <= 0;
      end else if (pileup_pack_item.kind == ITEM_WORD) begin
        words_q <= words_q + 1;
      end else begin
        in_packet_q <= 1'b0;
      end
    end
  end

  // Packet on the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_in_packet_q <= 1'b0;
      port_beam_q      <= '0;
    end else if (port_take) begin
      if (!port_in_packet_q) begin
        port_in_packet_q <= 1'b1;
        port_beam_q      <= m_hist_tdata[11:8];
      end else if (m_hist_tlast) begin
        port_in_packet_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Items
  // --------------------------------------------------------------------------

  a_item_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && pileup_pack_item.kind == ITEM_HEADER |-> !in_packet_q)
  else $error("slr_spad_pack: header inside a packet");

  a_item_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && pileup_pack_item.kind != ITEM_HEADER |->
      in_packet_q && pileup_pack_item.beam == item_beam_q)
  else $error("slr_spad_pack: word or trailer outside the packet of its beam");

  a_item_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid |-> pileup_pack_item.kind inside {ITEM_HEADER, ITEM_WORD, ITEM_TRAILER})
  else $error("slr_spad_pack: item of unknown kind");

  a_item_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && pileup_pack_item.kind == ITEM_TRAILER |->
      words_q * WORD_BINS == int'(read_desc.cfg.num_bins) && !pair_open_q)
  else
    $error("slr_spad_pack: trailer after %0d words for %0d bins", words_q, read_desc.cfg.num_bins);

  a_item_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && pileup_pack_item.last |-> pileup_pack_item.kind == ITEM_TRAILER)
  else $error("slr_spad_pack: last flag on an item that is not a trailer");

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("slr_spad_pack: beat pushed into a full queue");

  a_slices_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_empty == {QUEUE_SLICES{queue_empty}} &&
      slice_count == {QUEUE_SLICES{queue_count}})
  else $error("slr_spad_pack: queue slices disagree on their occupancy");

  a_done_on_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_read_done == (queue_push && beat_final_q))
  else $error("slr_spad_pack: done pulse not on the last trailer entering the queue");

  a_final_is_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) beat_final_q |-> beat_last_q)
  else $error("slr_spad_pack: last histogram beat that is not a trailer");

  a_credit_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> pack_read_credit == $past(
      port_take
  ))
  else $error("slr_spad_pack: credit pulse not one cycle after a taken beat");

  a_hist_sent :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> pack_regs_hist_sent == $past(
      port_take && m_hist_tlast
  ))
  else $error("slr_spad_pack: packet count pulse not one cycle after a taken trailer");

  // --------------------------------------------------------------------------
  // Stream
  // --------------------------------------------------------------------------

  // The queue may hold a random state until the first clock edge, because a
  // start in reset gives the reset no falling edge
  a_tvalid_reset :
  assert property (@(posedge clk) armed && !rst_n |-> !m_hist_tvalid)
  else $error("slr_spad_pack: tvalid high in reset");

  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_hist_tvalid && !m_hist_tready |=>
      m_hist_tvalid && $stable(
      m_hist_tdata
  ) && $stable(
      m_hist_tlast
  ))
  else $error("slr_spad_pack: beat withdrawn or changed before it was taken");

  a_stream_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_hist_tvalid |-> !$isunknown(
      {m_hist_tdata, m_hist_tlast}
  ))
  else $error("slr_spad_pack: unknown bits in a valid beat");

  a_port_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_hist_tvalid && !port_in_packet_q |->
      m_hist_tdata[3:0] == KIND_HEADER && !m_hist_tlast)
  else $error("slr_spad_pack: packet does not start with a header beat");

  a_port_trailer :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_hist_tvalid && m_hist_tlast |->
      m_hist_tdata[3:0] == KIND_TRAILER && m_hist_tdata[11:8] == port_beam_q)
  else $error("slr_spad_pack: tlast on a beat that is not the trailer of its packet");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);

  c_stream_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_hist_tvalid && !m_hist_tready);

  c_trailer_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      item_valid && pileup_pack_item.kind == ITEM_TRAILER && read_desc.short_hist);

  c_trailer_pregate_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      item_valid && pileup_pack_item.kind == ITEM_TRAILER &&
      read_desc.pregate[pileup_pack_item.beam] == '1);

endmodule

bind slr_spad_pack slr_spad_pack_chk #(.QUEUE_SLICES(QUEUE_SLICES)) u_slr_spad_pack_chk (.*);

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */
