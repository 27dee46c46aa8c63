// ============================================================================
// slr_spad_pack.sv : histogram beats, output queue and stream master
// ============================================================================

module slr_spad_pack
  import slr_spad_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Readout and correction
    // The packer reads the descriptor's first shot, counts and settings only
    /* verilator lint_off UNUSEDSIGNAL */
    input  spad_hist_desc_t read_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  spad_corr_item_t pileup_pack_item,
    output logic            pack_read_credit,
    output logic            pack_read_done,
    output logic            pack_regs_hist_sent,

    // Histogram stream
    output logic                   m_hist_tvalid,
    input  logic                   m_hist_tready,
    output logic [HIST_DATA_W-1:0] m_hist_tdata,
    output logic                   m_hist_tlast
);

  localparam int unsigned PAIR_W = WORD_BINS * CORR_W;
  // Largest memory that synthesis keeps in flops
  localparam int unsigned FLOP_MEMORY_BITS = 4096;
  localparam int unsigned QUEUE_SLICES = (HIST_DATA_W * OUT_QUEUE_DEPTH + FLOP_MEMORY_BITS - 1) /
      FLOP_MEMORY_BITS;
  localparam int unsigned SLICE_W = HIST_DATA_W / QUEUE_SLICES;
  localparam int unsigned QUEUE_COUNT_W = $clog2(OUT_QUEUE_DEPTH + 1);
  localparam logic [PREGATE_W-1:0] PREGATE_MAX = '1;

  // --------------------------------------------------------------------------
  // Word pairs
  // --------------------------------------------------------------------------

  logic                             item_header;
  logic                             item_word;
  logic                             item_trailer;
  logic                             pair_open_q;
  logic [   PAIR_W-1:0]             pair_first_q;
  logic [BEAT_BINS-1:0][CORR_W-1:0] bin_beat;

  assign item_header  = pileup_pack_item.valid && (pileup_pack_item.kind == ITEM_HEADER);
  assign item_word    = pileup_pack_item.valid && (pileup_pack_item.kind == ITEM_WORD);
  assign item_trailer = pileup_pack_item.valid && (pileup_pack_item.kind == ITEM_TRAILER);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open_q <= 1'b0;
    end else if (item_header || item_trailer) begin
      pair_open_q <= 1'b0;
    end else if (item_word) begin
      pair_open_q <= !pair_open_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_first_q <= '0;
    end else if (item_word && !pair_open_q) begin
      pair_first_q <= pileup_pack_item.values;
    end
  end

  // First word of the pair in the low half of the beat
  assign bin_beat = {pileup_pack_item.values, pair_first_q};

  // --------------------------------------------------------------------------
  // Header and trailer
  // --------------------------------------------------------------------------

  spad_header_beat_t                  header_beat;
  spad_trailer_beat_t                 trailer_beat;
  spad_bin_classes_t                  classes;
  logic               [PREGATE_W-1:0] pregate;

  assign classes = pileup_pack_item.classes;
  assign pregate = read_desc.pregate[pileup_pack_item.beam];

  always_comb begin
    header_beat            = '0;
    header_beat.kind       = KIND_HEADER;
    header_beat.format     = BEAT_FORMAT;
    header_beat.beam       = 4'(pileup_pack_item.beam);
    header_beat.mode       = read_desc.cfg.mode;
    header_beat.bin_shift  = read_desc.cfg.bin_shift;
    header_beat.dead_bins  = read_desc.cfg.dead_bins;
    header_beat.num_bins   = 11'(read_desc.cfg.num_bins);
    header_beat.shots      = 11'(read_desc.shots);
    header_beat.dropped    = read_desc.dropped;
    header_beat.gate_start = read_desc.cfg.gate_start[pileup_pack_item.beam];
    header_beat.seq_first  = read_desc.seq_first;
    header_beat.tod_first  = read_desc.tod_first;
  end

  always_comb begin
    trailer_beat                          = '0;
    trailer_beat.kind                     = KIND_TRAILER;
    trailer_beat.format                   = BEAT_FORMAT;
    trailer_beat.beam                     = 4'(pileup_pack_item.beam);
    trailer_beat.no_info                  = 16'(classes.no_info);
    trailer_beat.saturated                = 16'(classes.saturated);
    trailer_beat.negative                 = 16'(classes.negative);
    trailer_beat.full                     = 16'(classes.full);
    trailer_beat.pregate                  = pregate;
    trailer_beat.seq_first                = read_desc.seq_first;
    trailer_beat.flags[FLAG_SHORT]        = read_desc.short_hist;
    trailer_beat.flags[FLAG_DROPS]        = (read_desc.dropped != '0);
    trailer_beat.flags[FLAG_NO_INFO]      = (classes.no_info != '0);
    trailer_beat.flags[FLAG_SATURATED]    = (classes.saturated != '0);
    trailer_beat.flags[FLAG_NEGATIVE]     = (classes.negative != '0);
    trailer_beat.flags[FLAG_FULL]         = (classes.full != '0);
    trailer_beat.flags[FLAG_PREGATE_FULL] = (pregate == PREGATE_MAX);
  end

  // --------------------------------------------------------------------------
  // Beat register
  // --------------------------------------------------------------------------

  logic                   beat_valid_q;
  logic                   beat_last_q;
  logic                   beat_final_q;
  logic [HIST_DATA_W-1:0] beat_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
      beat_final_q <= 1'b0;
    end else begin
      beat_valid_q <= item_header || item_trailer || (item_word && pair_open_q);
      beat_last_q  <= item_trailer;
      beat_final_q <= item_trailer && pileup_pack_item.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_data_q <= '0;
    end else if (item_header) begin
      beat_data_q <= header_beat;
    end else if (item_trailer) begin
      beat_data_q <= trailer_beat;
    end else if (item_word && pair_open_q) begin
      beat_data_q <= bin_beat;
    end
  end

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------

  logic                                        queue_push;
  logic                                        queue_pop;
  logic                                        queue_empty;
  logic                                        queue_tlast;
  // Full and the count are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        queue_full;
  logic [QUEUE_COUNT_W-1:0]                    queue_count;
  // Every slice keeps the same occupancy as the queue of tlast
  logic [ QUEUE_SLICES-1:0]                    slice_full;
  logic [ QUEUE_SLICES-1:0]                    slice_empty;
  logic [ QUEUE_SLICES-1:0][QUEUE_COUNT_W-1:0] slice_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_push = beat_valid_q;
  assign queue_pop  = m_hist_tvalid && m_hist_tready;

  // The data of the beats is kept in slices within the flop memory limit,
  // and tlast in a queue of its own.
  if (HIST_DATA_W % QUEUE_SLICES != 0) begin : g_bad_slices
    $error("slr_spad_pack: the beat does not split into %0d equal slices", QUEUE_SLICES);
  end

  slr_fifo #(
      .WIDTH(1),
      .DEPTH(OUT_QUEUE_DEPTH)
  ) u_queue_last (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(beat_last_q),
      .pop      (queue_pop),
      .pop_data (queue_tlast),
      .full     (queue_full),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  for (genvar slice = 0; slice < QUEUE_SLICES; slice++) begin : g_queue
    slr_fifo #(
        .WIDTH(SLICE_W),
        .DEPTH(OUT_QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (queue_push),
        .push_data(beat_data_q[slice*SLICE_W+:SLICE_W]),
        .pop      (queue_pop),
        .pop_data (m_hist_tdata[slice*SLICE_W+:SLICE_W]),
        .full     (slice_full[slice]),
        .empty    (slice_empty[slice]),
        .count    (slice_count[slice])
    );
  end

  assign m_hist_tvalid  = !queue_empty;
  assign pack_read_done = queue_push && beat_final_q;

  // The queue's storage has no reset, so tlast is held low while the queue is
  // empty to keep the port known after reset.
  assign m_hist_tlast = queue_tlast && !queue_empty;

  // --------------------------------------------------------------------------
  // Credits and sent packets
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_read_credit    <= 1'b0;
      pack_regs_hist_sent <= 1'b0;
    end else begin
      pack_read_credit    <= queue_pop;
      pack_regs_hist_sent <= queue_pop && m_hist_tlast;
    end
  end

endmodule
