// ============================================================================
// slr_fv_spad_hist.sv : SPAD histogram unit counts every stored event
// ============================================================================

// The proof follows one bin, chosen freely and held: one bank, one word and
// one lane. Every bin is updated by the same logic, so the result holds for
// each of them. The count is known from the first clear of its word, by the
// clear after reset or by the readout.
module slr_fv_spad_hist
  import slr_spad_pkg::*;
#(
    localparam int unsigned BANKS = 2
) (
    input logic clk,
    input logic rst_n,

    // Frame unit
    input spad_bin_event_t frame_hist_event,

    // Readout
    input spad_word_cmd_t                   read_hist_rd_cmd,
    input spad_word_cmd_t                   read_hist_clr_cmd,
    input logic                             read_hist_init_clear,
    input logic           [WORD_ADDR_W-1:0] read_hist_init_word,

    // Bin followed by the proof
    input logic                   track_bank,
    input logic [WORD_ADDR_W-1:0] track_word,
    input logic [     LANE_W-1:0] track_lane
);

  localparam int unsigned BEAM = 0;
  localparam logic [COUNT_W-1:0] COUNT_FULL = '1;

  logic started;

  slr_fv_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started)
  );

  // --------------------------------------------------------------------------
  // Histogram unit
  // --------------------------------------------------------------------------

  logic [WORD_W-1:0] hist_read_data;

  slr_spad_hist #(.BEAM(BEAM)) u_hist (.*);

  // --------------------------------------------------------------------------
  // Bin followed
  // --------------------------------------------------------------------------

  logic                   bank_q;
  logic [WORD_ADDR_W-1:0] word_q;
  logic [     LANE_W-1:0] lane_q;

  always_ff @(posedge clk) begin
    bank_q <= track_bank;
    word_q <= track_word;
    lane_q <= track_lane;
  end

  always_comb begin
    if (started) begin
      assume (track_bank == bank_q && track_word == word_q && track_lane == lane_q);
    end
  end

  // --------------------------------------------------------------------------
  // Events in flight
  // --------------------------------------------------------------------------

  // Banks with an event at the bank read, the increment or the bank write
  logic [BANKS-1:0] event_banks;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_event_bank
    assign event_banks[bank] =
        (frame_hist_event.valid && frame_hist_event.bank == 1'(bank))
        || (u_hist.rmw_valid_s1 && u_hist.rmw_bank_s1 == 1'(bank))
        || (u_hist.rmw_valid_s2 && u_hist.rmw_bank_s2 == 1'(bank));
  end

  // --------------------------------------------------------------------------
  // Assumptions: the readout keeps off the banks of events in flight
  // --------------------------------------------------------------------------

  // The readout reads and clears only the bank under readout, which no event
  // reaches, and the clear after reset runs alone, before the first event
  logic read_here;
  logic clear_here;

  assign read_here  = read_hist_rd_cmd.valid && read_hist_rd_cmd.beam == BEAM_W'(BEAM);
  assign clear_here = read_hist_clr_cmd.valid && read_hist_clr_cmd.beam == BEAM_W'(BEAM);

  always_comb begin
    if (started) begin
      assume (!read_here || !event_banks[read_hist_rd_cmd.bank]);
      assume (!clear_here || !event_banks[read_hist_clr_cmd.bank]);
      assume (!read_hist_init_clear || (event_banks == '0 && !read_hist_rd_cmd.valid
                                         && !read_hist_clr_cmd.valid));
    end
  end

  // --------------------------------------------------------------------------
  // Reference count
  // --------------------------------------------------------------------------

  // Events of the bin that entered before this cycle, stopping at 65,535,
  // from the last clear of its word
  logic               event_bin;
  logic               clear_bin;
  logic [COUNT_W-1:0] count_q;
  logic               known_q;

  assign event_bin = frame_hist_event.valid && frame_hist_event.bank == bank_q
      && frame_hist_event.word == word_q && frame_hist_event.lane == lane_q;
  assign clear_bin = (clear_here && read_hist_clr_cmd.bank == bank_q
                      && read_hist_clr_cmd.word == word_q)
      || (read_hist_init_clear && read_hist_init_word == word_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= 1'b0;
    end else if (clear_bin) begin
      known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (clear_bin) begin
      count_q <= '0;
    end else if (event_bin && count_q != COUNT_FULL) begin
      count_q <= count_q + 1'b1;
    end
  end

  function automatic logic [COUNT_W-1:0] plus(input logic [COUNT_W-1:0] count, input logic step);
    return (step && count != COUNT_FULL) ? count + 1'b1 : count;
  endfunction

  // --------------------------------------------------------------------------
  // Stored count and the updates ahead of it
  // --------------------------------------------------------------------------

  typedef logic [WORD_BINS-1:0][COUNT_W-1:0] word_counts_t;

  word_counts_t [BANKS-1:0] stored_word;
  logic [COUNT_W-1:0] stored;
  logic [COUNT_W-1:0] writing;
  logic word_s1;
  logic bin_s1;
  logic word_s2;

  assign stored_word[0] = word_counts_t'(u_hist.g_bank[0].u_ram.g_flops.memory_q[word_q]);
  assign stored_word[1] = word_counts_t'(u_hist.g_bank[1].u_ram.g_flops.memory_q[word_q]);
  assign stored = stored_word[bank_q][lane_q];
  assign writing = u_hist.rmw_data_s2[lane_q];
  assign word_s1 = u_hist.rmw_valid_s1 && u_hist.rmw_bank_s1 == bank_q
      && u_hist.rmw_word_s1 == word_q;
  assign bin_s1 = word_s1 && u_hist.rmw_lane_s1 == lane_q;
  assign word_s2 = u_hist.rmw_valid_s2 && u_hist.rmw_bank_s2 == bank_q
      && u_hist.rmw_word_s2 == word_q;

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (started && rst_n && known_q) begin
      // With no update of its word in flight, the bin holds every event
      // since the clear of its word, stopping at 65,535
      a_bin_count : assert (word_s1 || word_s2 || stored == count_q);

      // Helpers: the bin as the updates in flight leave it
      h_stored : assert (word_s2 || plus(stored, bin_s1) == count_q);
      h_writing : assert (!word_s2 || plus(writing, bin_s1) == count_q);
    end
  end

endmodule
