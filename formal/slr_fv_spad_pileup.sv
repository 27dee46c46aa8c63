// ============================================================================
// slr_fv_spad_pileup.sv : SPAD correction item order and latency
// ============================================================================

// Only the item fields are followed, so the correction datapath falls out of
// the proof. The descriptor and the counts are free.
module slr_fv_spad_pileup
  import slr_spad_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Readout
    input spad_hist_desc_t read_desc,
    input spad_raw_item_t  read_pileup_item
);

  localparam int unsigned LATENCY = 16;

  logic started;

  slr_fv_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // --------------------------------------------------------------------------
  // Correction
  // --------------------------------------------------------------------------

  spad_corr_item_t     pileup_pack_item;
  spad_pileup_counts_t pileup_regs_counts;

  slr_spad_pileup u_pileup (.*);

  // --------------------------------------------------------------------------
  // Reference: the raw items, LATENCY cycles back
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic              valid;
    spad_item_e        kind;
    logic              guard;
    logic              last;
    logic [BEAM_W-1:0] beam;
  } item_t;

  item_t item_in;
  item_t delay_q [LATENCY];

  always_comb begin
    item_in       = '0;
    item_in.valid = read_pileup_item.valid;
    item_in.kind  = read_pileup_item.kind;
    item_in.guard = read_pileup_item.guard;
    item_in.last  = read_pileup_item.last;
    item_in.beam  = read_pileup_item.beam;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        delay_q[stage].valid <= 1'b0;
      end
    end else begin
      delay_q[0].valid <= item_in.valid;
      for (int stage = 1; stage < LATENCY; stage++) begin
        delay_q[stage].valid <= delay_q[stage-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    delay_q[0].kind  <= item_in.kind;
    delay_q[0].guard <= item_in.guard;
    delay_q[0].last  <= item_in.last;
    delay_q[0].beam  <= item_in.beam;
    for (int stage = 1; stage < LATENCY; stage++) begin
      delay_q[stage].kind  <= delay_q[stage-1].kind;
      delay_q[stage].guard <= delay_q[stage-1].guard;
      delay_q[stage].last  <= delay_q[stage-1].last;
      delay_q[stage].beam  <= delay_q[stage-1].beam;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  item_t expected;
  logic  expected_valid;

  assign expected       = delay_q[LATENCY-1];
  assign expected_valid = expected.valid && !(expected.kind == ITEM_WORD && expected.guard);

  // Helpers: each stage of the item pipeline holds the item that entered
  // that many cycles before
  localparam int unsigned SIDE_STAGES = LATENCY - 1;

  for (genvar stage = 0; stage < SIDE_STAGES; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        h_valid : assert (u_pileup.valid_q[stage] == delay_q[stage].valid);
        h_side :
        assert (!delay_q[stage].valid || (u_pileup.side_q[stage].kind == delay_q[stage].kind
                                          && u_pileup.side_q[stage].guard == delay_q[stage].guard
                                          && u_pileup.side_q[stage].last == delay_q[stage].last
                                          && u_pileup.side_q[stage].beam == delay_q[stage].beam));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Every item but a guard word leaves LATENCY cycles after it entered,
      // in order and with its kind, beam and last flag
      a_item_valid : assert (pileup_pack_item.valid == expected_valid);
      a_item_fields :
      assert (!expected_valid || (pileup_pack_item.kind == expected.kind
                                  && pileup_pack_item.beam == expected.beam
                                  && pileup_pack_item.last == expected.last));
    end
  end

endmodule
