// ============================================================================
// slr_fv_spad_pack.sv : SPAD output queue and credits of the packer
// ============================================================================

// The item stream is free but for the flow control of the specification:
// the items that take a credit (header, first of each pair of output words,
// trailer), less the credits returned, never exceed OUT_QUEUE_DEPTH. The
// readout's proof gives this at its output, and the correction only delays
// items and removes guard words, which take no credit.
module slr_fv_spad_pack
  import slr_spad_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Readout and correction
    input spad_hist_desc_t read_desc,
    input spad_corr_item_t pileup_pack_item,

    // Histogram stream
    input logic m_hist_tready
);

  localparam int unsigned USE_W = $clog2(OUT_QUEUE_DEPTH + 1) + 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(OUT_QUEUE_DEPTH + 1);

  logic started;

  slr_fv_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // --------------------------------------------------------------------------
  // Packer
  // --------------------------------------------------------------------------

  logic                   pack_read_credit;
  logic                   pack_read_done;
  logic                   pack_regs_hist_sent;
  logic                   m_hist_tvalid;
  logic [HIST_DATA_W-1:0] m_hist_tdata;
  logic                   m_hist_tlast;

  slr_spad_pack u_pack (.*);

  // --------------------------------------------------------------------------
  // Credits by the rule, at the packer's input
  // --------------------------------------------------------------------------

  logic             item_valid;
  logic             item_word;
  logic             pair_second_q;
  logic             item_credited;
  logic [USE_W-1:0] in_use_q;
  logic [USE_W-1:0] in_use_next;

  assign item_valid = pileup_pack_item.valid;
  assign item_word = item_valid && pileup_pack_item.kind == ITEM_WORD;
  assign item_credited = item_valid && (pileup_pack_item.kind inside {ITEM_HEADER, ITEM_TRAILER}
      || (item_word && !pair_second_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_second_q <= 1'b0;
    end else if (item_valid && pileup_pack_item.kind inside {ITEM_HEADER, ITEM_TRAILER}) begin
      pair_second_q <= 1'b0;
    end else if (item_word) begin
      pair_second_q <= !pair_second_q;
    end
  end

  assign in_use_next = in_use_q + USE_W'(item_credited) - USE_W'(pack_read_credit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= in_use_next;
    end
  end

  always_comb begin
    if (started) begin
      assume (in_use_next <= USE_W'(OUT_QUEUE_DEPTH));
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic                     queue_push;
  logic                     queue_full;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic                     beat_taken_q;
  logic [        USE_W-1:0] held;

  assign queue_push  = u_pack.queue_push;
  assign queue_full  = u_pack.queue_full;
  assign queue_count = u_pack.queue_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_taken_q <= 1'b0;
    end else begin
      beat_taken_q <= m_hist_tvalid && m_hist_tready;
    end
  end

  // Credits accounted for inside the packer: beats queued, the beat being
  // built, an open pair and a credit on its way back
  assign held = USE_W'(queue_count) + USE_W'(u_pack.beat_valid_q) + USE_W'(u_pack.pair_open_q)
      + USE_W'(pack_read_credit);

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // No beat meets a full queue, and the queue holds OUT_QUEUE_DEPTH beats
      // at most
      a_queue_room : assert (!queue_push || !queue_full);
      a_queue_bound : assert (queue_count <= QUEUE_COUNT_W'(OUT_QUEUE_DEPTH));

      // One credit for each beat taken, and none for an item not received
      a_credit_per_beat : assert (pack_read_credit == beat_taken_q);
      a_credit_returned : assert (!pack_read_credit || in_use_q != '0);

      // Helpers: the packer's pair position is the rule's, and it holds no
      // more than the credits in use
      h_pair : assert (u_pack.pair_open_q == pair_second_q);
      h_held : assert (held <= in_use_q);
    end
  end

endmodule
