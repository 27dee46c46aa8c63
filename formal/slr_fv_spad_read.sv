// ============================================================================
// slr_fv_spad_read.sv : SPAD readout credits against the output queue
// ============================================================================

// Credits are counted at the readout's item output by the rule of the
// specification: one for each header, for the first of each pair of output
// words and for each trailer. The packer returns at most one credit for each
// such item, which is assumed here and proved on the packer.
module slr_fv_spad_read
  import slr_spad_pkg::*;
  import slr_fv_spad_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame unit
    input spad_hist_desc_t frame_read_desc,
    input logic            frame_read_desc_valid,

    // Histogram units
    input logic [BEAMS-1:0][WORD_W-1:0] hist_read_data,

    // Packer
    input logic pack_read_credit,
    input logic pack_read_done
);

  localparam int unsigned CREDIT_W = $clog2(OUT_QUEUE_DEPTH + 1);
  localparam int unsigned USE_W = CREDIT_W + 1;
  // Stages from an issue to the item output
  localparam int unsigned ITEM_STAGES = 4;

  logic started;

  slr_fv_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // --------------------------------------------------------------------------
  // Readout
  // --------------------------------------------------------------------------

  logic                              read_frame_done;
  logic                              read_frame_init_done;
  logic                              read_regs_clearing;
  spad_word_cmd_t                    read_hist_rd_cmd;
  spad_word_cmd_t                    read_hist_clr_cmd;
  logic                              read_hist_init_clear;
  logic            [WORD_ADDR_W-1:0] read_hist_init_word;
  spad_hist_desc_t                   read_desc;
  spad_raw_item_t                    read_pileup_item;

  slr_spad_read u_read (.*);

  // --------------------------------------------------------------------------
  // Assumptions: the frame unit's handover
  // --------------------------------------------------------------------------

  // A bank is under readout from the cycle after its handover to its freed
  // pulse, and the frame unit hands over only while none is
  logic iface_busy_q;
  logic iface_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iface_busy_q <= 1'b0;
      iface_bank_q <= 1'b0;
    end else if (frame_read_desc_valid) begin
      iface_busy_q <= 1'b1;
      iface_bank_q <= frame_read_desc.bank;
    end else if (read_frame_done) begin
      iface_busy_q <= 1'b0;
    end
  end

  always_comb begin
    if (started && frame_read_desc_valid) begin
      assume (!iface_busy_q && read_frame_init_done);
      // Settings of a handed histogram keep the commit rules
      assume (cfg_legal(frame_read_desc.cfg));
    end
  end

  // --------------------------------------------------------------------------
  // Credits by the rule, at the item output
  // --------------------------------------------------------------------------

  logic             item_valid;
  logic             item_output_word;
  logic             pair_second_q;
  logic             item_credited;
  logic [USE_W-1:0] in_use_q;

  assign item_valid = read_pileup_item.valid;
  assign item_output_word = item_valid && read_pileup_item.kind == ITEM_WORD
      && !read_pileup_item.guard;
  assign item_credited    = item_valid && (read_pileup_item.kind != ITEM_WORD
      || (!read_pileup_item.guard && !pair_second_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_second_q <= 1'b0;
    end else if (item_valid && read_pileup_item.kind != ITEM_WORD) begin
      pair_second_q <= 1'b0;
    end else if (item_output_word) begin
      pair_second_q <= !pair_second_q;
    end
  end

  // Credits held by items that left the readout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= in_use_q + USE_W'(item_credited) - USE_W'(pack_read_credit);
    end
  end

  // The packer returns a credit only for a beat it holds, so never one for
  // an item still to come
  always_comb begin
    if (started) begin
      assume (!pack_read_credit || in_use_q != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Credits taken by the readout, carried to the item output
  // --------------------------------------------------------------------------

  logic [ITEM_STAGES-1:0] taken_q;
  logic [   USE_W-1:0]    in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= {taken_q[ITEM_STAGES-2:0], u_read.credit_take};
    end
  end

  // Items issued and not yet past the output
  always_comb begin
    in_flight = '0;
    for (int stage = 0; stage < ITEM_STAGES; stage++) begin
      in_flight = in_flight + USE_W'(taken_q[stage]);
    end
  end

  // --------------------------------------------------------------------------
  // Pair position of the readout
  // --------------------------------------------------------------------------

  // The readout's position follows from the rule's position at the output
  // and the items in flight, oldest first
  function automatic logic pair_after(input logic pair, input logic valid, input spad_item_e kind,
                                      input logic guard);
    if (valid && kind != ITEM_WORD) begin
      return 1'b0;
    end
    return pair ^ (valid && kind == ITEM_WORD && !guard);
  endfunction

  logic pair_output;
  logic pair_s3;
  logic pair_s2;
  logic pair_expected;

  assign pair_output = pair_after(
      pair_second_q, read_pileup_item.valid, read_pileup_item.kind, read_pileup_item.guard
  );
  assign pair_s3 = pair_after(
      pair_output, u_read.meta_s3.valid, u_read.meta_s3.kind, u_read.meta_s3.guard
  );
  assign pair_s2 = pair_after(
      pair_s3, u_read.meta_s2.valid, u_read.meta_s2.kind, u_read.meta_s2.guard
  );
  assign pair_expected = pair_after(
      pair_s2, u_read.meta_s1.valid, u_read.meta_s1.kind, u_read.meta_s1.guard
  );

  // The frontend does not reach the readout's state names by a hierarchical
  // name, so READ_WORDS is given here
  localparam logic [2:0] READ_WORDS = 3'd2;

  logic                   words_state;
  logic [WORD_ADDR_W-1:0] word;
  logic [WORD_ADDR_W-1:0] guard_words;
  logic [WORD_ADDR_W-1:0] last_word;

  assign words_state = u_read.state_q == READ_WORDS;
  assign word        = u_read.word_q;
  assign guard_words = u_read.guard_words_q;
  assign last_word   = u_read.last_word_q;

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic                init_done_q;
  logic [CREDIT_W-1:0] credit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= read_frame_init_done;
    end
  end

  assign credit = u_read.credit_q;

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // A bank is freed only while under readout, and the clear after reset
      // runs until it ends, once
      a_done_busy : assert (!read_frame_done || iface_busy_q);
      a_init_held : assert (!init_done_q || read_frame_init_done);
      a_init_clear : assert (read_hist_init_clear == !read_frame_init_done);

      // Reads and clears only in the bank under readout, and none while the
      // banks are cleared after reset
      a_read_owned :
      assert (!read_hist_rd_cmd.valid || (iface_busy_q && read_hist_rd_cmd.bank == iface_bank_q
                                           && !read_hist_init_clear));
      a_clear_owned :
      assert (!read_hist_clr_cmd.valid || (iface_busy_q && read_hist_clr_cmd.bank == iface_bank_q
                                            && !read_hist_init_clear));

      // Every item takes a credit exactly when the rule gives it one
      a_credit_rule : assert (!item_valid || taken_q[ITEM_STAGES-1] == item_credited);
      a_credit_only_item : assert (item_valid || !taken_q[ITEM_STAGES-1]);

      // Items holding a credit never exceed the queue
      a_credit_bound : assert (in_use_q <= USE_W'(OUT_QUEUE_DEPTH));
      a_credit_range : assert (credit <= CREDIT_W'(OUT_QUEUE_DEPTH));

      // Helper: the readout is busy from the handover to its freed pulse
      h_busy : assert (iface_busy_q == (u_read.busy || read_frame_done));

      // Helpers: commands of the histogram under readout, after the clear
      h_desc_bank : assert (!u_read.busy || u_read.desc_q.bank == iface_bank_q);
      h_read_cmd :
      assert (!read_hist_rd_cmd.valid || (u_read.busy && read_hist_rd_cmd.bank == u_read.desc_q.bank));
      h_clear_cmd :
      assert (!read_hist_clr_cmd.valid || (u_read.busy && read_hist_clr_cmd.bank == u_read.desc_q.bank));
      h_clear_idle : assert (!read_hist_init_clear || !u_read.busy);

      // Helper: the readout's count agrees with the items
      h_credit_sum : assert (USE_W'(credit) + in_flight + in_use_q == USE_W'(OUT_QUEUE_DEPTH));

      // Helpers: pair position of the readout against the items, and an even
      // number of output words in each packet
      h_pair_fold : assert (pair_expected == u_read.pair_second_q);
      h_pair_rest : assert (words_state || !u_read.pair_second_q);
      h_pair_word :
      assert (!words_state || u_read.pair_second_q == (word > guard_words && word[0] != guard_words[0]));
      h_word_range : assert (!words_state || word <= last_word);
      h_span :
      assert (!u_read.busy || (guard_words <= last_word && last_word[0] != guard_words[0]));
    end
  end

endmodule
