// ============================================================================
// tb_spad_event_chk.sv : port events against stored events, and the drain
// ============================================================================

`include "tb_macros.svh"

// Checkers observe only the fields of the interface structs they need.
/* verilator lint_off UNUSEDSIGNAL */
// Bookkeeping is blocking so that it is complete within the edge; the
// properties read flops only.
/* verilator lint_off BLKSEQ */

module tb_spad_event_chk
  import slr_spad_pkg::*;
(
  input logic                              clk,
  input logic                              rst_sync_n,
  input logic                              tdc_shot_start,
  input logic                              tdc_shot_end,
  input logic [BEAMS-1:0]                  tdc_event_valid,
  input logic [BEAMS-1:0][CODE_W-1:0]      tdc_event_code,
  input logic                              regs_frame_enable,
  input spad_bin_event_t [BEAMS-1:0]       frame_hist_event,
  input spad_hist_desc_t                   frame_read_desc,
  input logic                              frame_read_desc_valid
);

  localparam int REPORT_LIMIT = 8;

  // --------------------------------------------------------------------------
  // Shots and events at the ports
  // --------------------------------------------------------------------------
  // Each shot start seen while enabled takes the next sequence number
  // (section 4.1), accepted or dropped. The events of a shot are kept until
  // the handover of its histogram, or dropped there when no histogram holds
  // the shot.
  typedef struct {
    int unsigned       seq;
    int                beam;
    logic [CODE_W-1:0] code;
  } port_event_t;

  port_event_t events[$];
  longint      end_cycle[int unsigned];
  bit          shot_open;
  int unsigned open_seq;
  int unsigned seq_next;
  longint      edges;

  // Stored events per bank, beam and stored bin since the bank's last handover
  int unsigned observed[2][BEAMS][BINS_MAX];

  // Totals for the report
  int          handovers;
  longint      events_matched;
  int          faults;

  logic        conservation_fault;
  logic        drain_fault;

  function automatic void clear_bank(int bank);
    for (int b = 0; b < BEAMS; b++) begin
      for (int k = 0; k < BINS_MAX; k++) observed[bank][b][k] = 0;
    end
  endfunction

  function automatic void restart();
    events.delete();
    end_cycle.delete();
    shot_open = 1'b0;
    open_seq  = 0;
    seq_next  = 0;
    clear_bank(0);
    clear_bank(1);
  endfunction

  initial begin
    edges          = 0;
    handovers      = 0;
    events_matched = 0;
    faults         = 0;
    restart();
  end

  function automatic void port_cycle();
    bit          owner_known;
    int unsigned owner;

    // Owner of this cycle's events: the shot that a start opens, else the
    // shot open before it, ending here or not. Every start ends an open shot,
    // and only a start while enabled opens one (sections 2.1 and 4.5).
    owner_known = shot_open;
    owner       = open_seq;
    if (tdc_shot_end && shot_open) begin
      end_cycle[open_seq] = edges;
      shot_open = 1'b0;
    end
    if (tdc_shot_start) begin
      if (shot_open) end_cycle[open_seq] = edges - 1;
      shot_open   = 1'b0;
      owner_known = 1'b0;
    end
    if (tdc_shot_start && regs_frame_enable) begin
      shot_open   = 1'b1;
      open_seq    = seq_next;
      seq_next    = seq_next + 1;
      owner_known = 1'b1;
      owner       = open_seq;
    end
    if (owner_known) begin
      for (int b = 0; b < BEAMS; b++) begin
        if (tdc_event_valid[b]) begin
          port_event_t entry;
          entry.seq  = owner;
          entry.beam = b;
          entry.code = tdc_event_code[b];
          events.push_back(entry);
        end
      end
    end
  endfunction

  // Stored bin of section 4.2, or -1 outside the bank
  function automatic int stored_bin(logic [CODE_W-1:0] code, int beam, spad_cfg_t cfg);
    logic signed [CODE_W:0] difference;
    int                     bin;
    int                     guard;
    guard      = (cfg.mode == MODE_DEAD) ? (int'(cfg.dead_bins) + WORD_BINS - 1) /
                                            WORD_BINS * WORD_BINS : 0;
    difference = $signed({1'b0, code}) - $signed({1'b0, cfg.gate_start[beam]});
    bin        = int'(difference) >>> cfg.bin_shift;
    bin        = bin + guard;
    return (bin >= 0 && bin < int'(cfg.num_bins) + guard) ? bin : -1;
  endfunction

  // --------------------------------------------------------------------------
  // Handover
  // --------------------------------------------------------------------------
  function automatic bit check_handover(spad_hist_desc_t desc, output bit drain_missed);
    int unsigned first;
    int unsigned last;
    int unsigned expected[BEAMS][BINS_MAX];
    int          bin;
    int          reported;
    bit          fault;
    int unsigned ended[$];

    fault        = 1'b0;
    drain_missed = 1'b0;
    first = desc.seq_first;
    last  = desc.seq_first + int'(desc.shots) - 1;
    handovers++;

    // Drain
    if (!end_cycle.exists(last)) begin
      $display("event check: histogram of shots %0d to %0d handed over before its last shot ended",
               first, last);
      drain_missed = 1'b1;
    end else if (edges - end_cycle[last] < longint'(DRAIN_CYCLES)) begin
      $display("event check: histogram of shots %0d to %0d handed over %0d cycles after its last shot end",
               first, last, edges - end_cycle[last]);
      drain_missed = 1'b1;
    end

    // Events of the histogram's shots on its enabled beams in its gate
    foreach (expected[b, k]) expected[b][k] = 0;
    while (events.size() > 0 && events[0].seq < first) void'(events.pop_front());
    while (events.size() > 0 && events[0].seq <= last) begin
      port_event_t entry;
      entry = events.pop_front();
      if (desc.cfg.beam_mask[entry.beam]) begin
        bin = stored_bin(entry.code, entry.beam, desc.cfg);
        if (bin >= 0) expected[entry.beam][bin]++;
      end
    end

    reported = 0;
    for (int b = 0; b < BEAMS; b++) begin
      for (int k = 0; k < BINS_MAX; k++) begin
        if (observed[desc.bank][b][k] != expected[b][k]) begin
          fault = 1'b1;
          if (reported < REPORT_LIMIT) begin
            $display("event check: shots %0d to %0d, bank %0d, beam %0d, stored bin %0d: %0d events stored, %0d sent",
                     first, last, desc.bank, b, k, observed[desc.bank][b][k], expected[b][k]);
          end
          reported++;
        end
        events_matched += longint'(expected[b][k]);
      end
    end
    clear_bank(int'(desc.bank));
    foreach (end_cycle[seq]) begin
      if (seq <= last) ended.push_back(seq);
    end
    foreach (ended[i]) end_cycle.delete(ended[i]);
    return fault;
  endfunction

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      restart();
      conservation_fault <= 1'b0;
      drain_fault        <= 1'b0;
    end else begin
      conservation_fault <= 1'b0;
      drain_fault        <= 1'b0;
      edges++;
      port_cycle();
      for (int b = 0; b < BEAMS; b++) begin
        if (frame_hist_event[b].valid) begin
          observed[frame_hist_event[b].bank][b][{frame_hist_event[b].word,
                                                 frame_hist_event[b].lane}]++;
        end
      end
      if (frame_read_desc_valid) begin
        bit drain_missed;
        if (check_handover(frame_read_desc, drain_missed)) begin
          conservation_fault <= 1'b1;
          faults++;
        end
        if (drain_missed) begin
          drain_fault <= 1'b1;
          faults++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Section 4.2: every event of an accepted shot on an enabled beam in the
  // gate is stored once, in its bin, in the bank of its histogram
  a_events_conserved: assert property (@(posedge clk) disable iff (!rst_sync_n)
    !conservation_fault)
  else `TB_ERROR(("stored events differ from the events sent (see the event check lines above)"))

  // Section 4.4: handover at least DRAIN_CYCLES after the closing shot end
  a_handover_drained: assert property (@(posedge clk) disable iff (!rst_sync_n)
    !drain_fault)
  else `TB_ERROR(("histogram handed over before its events drained (see above)"))

  function automatic void report();
    $display("event check: %0d handovers, %0d stored events matched, %0d faults", handovers,
             events_matched, faults);
  endfunction

endmodule
