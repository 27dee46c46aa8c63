// ============================================================================
// tb_spad_order_chk.sv : one histogram out per handover, in order
// ============================================================================

`include "tb_macros.svh"

// Checkers observe only the fields of the interface structs they need.
/* verilator lint_off UNUSEDSIGNAL */
// Bookkeeping is blocking so that it is complete within the edge; the
// properties read flops only.
/* verilator lint_off BLKSEQ */

module tb_spad_order_chk
  import slr_spad_pkg::*;
  import tb_spad_pkg::header_text;
  import tb_spad_pkg::trailer_text;
(
  input logic                   clk,
  input logic                   rst_sync_n,
  input spad_hist_desc_t        frame_read_desc,
  input logic                   frame_read_desc_valid,
  input logic                   pack_read_done,
  input logic                   m_hist_tvalid,
  input logic                   m_hist_tready,
  input logic [HIST_DATA_W-1:0] m_hist_tdata,
  input logic                   m_hist_tlast
);

  // --------------------------------------------------------------------------
  // Handovers waiting for their packets
  // --------------------------------------------------------------------------
  spad_hist_desc_t pending[$];
  int              handovers;
  int              histograms_out;
  int              dones;
  int              beam;
  int              position;
  logic            beat_fault;
  logic            done_fault;
  string           fault_text;

  function automatic int first_beam(logic [BEAMS-1:0] mask, int from);
    for (int b = from; b < BEAMS; b++) begin
      if (mask[b]) return b;
    end
    return BEAMS;
  endfunction

  // Expected position of a beat in the packet of the oldest handover. Sets
  // fault_text when the beat does not fit.
  function automatic void check_beat(logic [HIST_DATA_W-1:0] data, logic last);
    spad_header_beat_t  header;
    spad_trailer_beat_t trailer;
    spad_hist_desc_t    desc;
    int                 bin_beats;

    fault_text = "";
    if (pending.size() == 0) begin
      fault_text = "beat with no histogram handed over";
      return;
    end
    desc      = pending[0];
    bin_beats = int'(desc.cfg.num_bins) / BEAT_BINS;
    header    = spad_header_beat_t'(data);
    trailer   = spad_trailer_beat_t'(data);
    if (position == 0) begin
      beam = first_beam(desc.cfg.beam_mask, beam);
      if (header.kind != KIND_HEADER || int'(header.beam) != beam ||
          header.seq_first != desc.seq_first || header.num_bins != 11'(desc.cfg.num_bins) ||
          last) begin
        fault_text = $sformatf("header of beam %0d seq %0d expected, got kind %0d beam %0d seq %0d num_bins %0d last %0b",
                               beam, desc.seq_first, header.kind, header.beam, header.seq_first,
                               header.num_bins, last);
      end else if (header.format != BEAT_FORMAT || header.mode != 2'(desc.cfg.mode) ||
                   header.bin_shift != desc.cfg.bin_shift ||
                   header.dead_bins != desc.cfg.dead_bins ||
                   header.shots != 11'(desc.shots) || header.dropped != desc.dropped ||
                   header.gate_start != desc.cfg.gate_start[beam] ||
                   header.tod_first != desc.tod_first) begin
        fault_text = $sformatf("header of beam %0d seq %0d differs from its handover: %s",
                               beam, desc.seq_first, header_text(data));
      end
    end else if (position <= bin_beats) begin
      if (last) fault_text = $sformatf("m_hist_tlast on bin beat %0d of beam %0d", position - 1,
                                       beam);
    end else begin
      if (trailer.kind != KIND_TRAILER || int'(trailer.beam) != beam ||
          trailer.seq_first != desc.seq_first || !last) begin
        fault_text = $sformatf("trailer of beam %0d seq %0d expected, got kind %0d beam %0d seq %0d last %0b",
                               beam, desc.seq_first, trailer.kind, trailer.beam,
                               trailer.seq_first, last);
      end else if (trailer.format != BEAT_FORMAT || trailer.pregate != desc.pregate[beam] ||
                   trailer.flags[FLAG_SHORT] != desc.short_hist ||
                   trailer.flags[FLAG_DROPS] != (desc.dropped != 0) ||
                   trailer.flags[FLAG_PREGATE_FULL] != (desc.pregate[beam] == '1)) begin
        fault_text = $sformatf("trailer of beam %0d seq %0d differs from its handover: %s",
                               beam, desc.seq_first, trailer_text(data));
      end
    end

    // Advance whatever the outcome, on m_hist_tlast
    if (last) begin
      position = 0;
      beam     = first_beam(desc.cfg.beam_mask, beam + 1);
      if (beam >= BEAMS) begin
        void'(pending.pop_front());
        histograms_out++;
        beam = 0;
      end
    end else begin
      position++;
    end
  endfunction

  initial begin
    handovers      = 0;
    histograms_out = 0;
    dones          = 0;
    beam           = 0;
    position       = 0;
  end

  // Bookkeeping is blocking; the fault flags are flops that the properties
  // sample in the next cycle
  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      pending.delete();
      beam       = 0;
      position   = 0;
      dones      = handovers;
      beat_fault <= 1'b0;
      done_fault <= 1'b0;
    end else begin
      beat_fault <= 1'b0;
      done_fault <= 1'b0;
      if (m_hist_tvalid && m_hist_tready) begin
        check_beat(m_hist_tdata, m_hist_tlast);
        beat_fault <= fault_text != "";
        if (fault_text != "") $display("order check: %s", fault_text);
      end
      if (frame_read_desc_valid) begin
        pending.push_back(frame_read_desc);
        handovers++;
      end
      if (pack_read_done) begin
        done_fault <= dones >= handovers;
        dones++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Section 6.1: packets follow the handovers, beam by beam, tlast on trailers
  a_packets_in_order: assert property (@(posedge clk) disable iff (!rst_sync_n)
    !beat_fault)
  else `TB_ERROR(("histogram beat out of order (see the order check line above)"))

  // Section 8: one pack_read_done per handover
  a_done_per_handover: assert property (@(posedge clk) disable iff (!rst_sync_n)
    !done_fault)
  else `TB_ERROR(("pack_read_done without a histogram handed over"))

  function automatic void report();
    $display("order check: %0d handovers, %0d histograms sent whole, %0d waiting", handovers,
             histograms_out, pending.size());
  endfunction

endmodule
