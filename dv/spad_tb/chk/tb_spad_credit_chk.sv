// ============================================================================
// tb_spad_credit_chk.sv : readout credits against the output queue
// ============================================================================

`include "tb_macros.svh"

// Checkers observe only the fields of the interface structs they need.
/* verilator lint_off UNUSEDSIGNAL */

module tb_spad_credit_chk
  import slr_spad_pkg::*;
(
  input logic           clk,
  input logic           rst_sync_n,
  input spad_raw_item_t read_pileup_item,
  input logic           pack_read_credit
);

  // --------------------------------------------------------------------------
  // Credits in use
  // --------------------------------------------------------------------------
  // An item is seen after its read, and a credit returns after its beat has
  // passed the correction, so the count here never exceeds the readout's own.
  localparam int IN_USE_W = $clog2(OUT_QUEUE_DEPTH + 1) + 2;

  logic [IN_USE_W-1:0] in_use;
  logic [IN_USE_W-1:0] in_use_next;
  logic               output_word_odd;
  logic               takes;

  assign takes = read_pileup_item.valid &&
                 (read_pileup_item.kind == ITEM_HEADER || read_pileup_item.kind == ITEM_TRAILER ||
                  (read_pileup_item.kind == ITEM_WORD && !read_pileup_item.guard &&
                   !output_word_odd));

  assign in_use_next = in_use + IN_USE_W'(takes) - IN_USE_W'(pack_read_credit);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      in_use          <= '0;
      output_word_odd <= 1'b0;
    end else begin
      in_use <= in_use_next;
      if (read_pileup_item.valid && read_pileup_item.kind != ITEM_WORD) begin
        output_word_odd <= 1'b0;
      end else if (read_pileup_item.valid && !read_pileup_item.guard) begin
        output_word_odd <= !output_word_odd;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Section 8: a credit returns only for a beat that took one
  a_credit_returned_once: assert property (@(posedge clk) disable iff (!rst_sync_n)
    pack_read_credit |-> in_use != '0 || takes)
  else `TB_ERROR(("pack_read_credit with no credit in use"))

  // Section 6.1: the readout never holds more beats than the queue takes
  a_credit_bound: assert property (@(posedge clk) disable iff (!rst_sync_n)
    in_use_next <= IN_USE_W'(OUT_QUEUE_DEPTH))
  else `TB_ERROR(("%0d credits in use, the output queue holds %0d", in_use_next,
                  OUT_QUEUE_DEPTH))

  // Every credit in use, so the readout waits for the queue
  c_credits_exhausted: cover property (@(posedge clk) disable iff (!rst_sync_n)
    in_use_next == IN_USE_W'(OUT_QUEUE_DEPTH));

endmodule
