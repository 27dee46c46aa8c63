// ============================================================================
// slr_spad_hist_chk.sv : bound assertions for slr_spad_hist
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */

module slr_spad_hist_chk
  import slr_spad_pkg::*;
#(
    parameter int BEAM = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input spad_bin_event_t        frame_hist_event,
    input spad_word_cmd_t         read_hist_rd_cmd,
    input spad_word_cmd_t         read_hist_clr_cmd,
    input logic                   read_hist_init_clear,
    input logic [WORD_ADDR_W-1:0] read_hist_init_word,
    input logic [     WORD_W-1:0] hist_read_data,
    input logic                   rmw_valid_s2,
    input logic                   rmw_bank_s2,
    input logic [WORD_ADDR_W-1:0] rmw_word_s2,
    input logic [     WORD_W-1:0] rmw_data_s2,
    input logic [            1:0] rmw_read,
    input logic [            1:0] rmw_write,
    input logic [            1:0] out_read_bank,
    input logic [            1:0] out_clear_bank
);

  localparam int BANKS = 2;
  localparam logic [COUNT_W-1:0] COUNT_FULL = '1;

  typedef logic [WORD_BINS-1:0][COUNT_W-1:0] word_counts_t;

  // Failure count, read by testbenches
  int unsigned failures = 0;

  // --------------------------------------------------------------------------
  // Recent traffic
  // --------------------------------------------------------------------------

  logic                   out_read;
  logic                   out_clear;
  logic [      BANKS-1:0] readout_bank;
  logic [      BANKS-1:0] event_bank;
  logic [      BANKS-1:0] readout_bank_q1;
  logic [      BANKS-1:0] readout_bank_q2;
  logic [      BANKS-1:0] event_bank_q1;
  logic [      BANKS-1:0] event_bank_q2;
  logic                   event_valid_q1;
  logic                   event_valid_q2;
  logic                   event_bank_id_q1;
  logic                   event_bank_id_q2;
  logic [WORD_ADDR_W-1:0] event_word_q1;
  logic [WORD_ADDR_W-1:0] event_word_q2;

  assign out_read  = read_hist_rd_cmd.valid && (read_hist_rd_cmd.beam == BEAM_W'(BEAM));
  assign out_clear = read_hist_clr_cmd.valid && (read_hist_clr_cmd.beam == BEAM_W'(BEAM));

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign readout_bank[bank] = (out_read && read_hist_rd_cmd.bank == 1'(bank))
        || (out_clear && read_hist_clr_cmd.bank == 1'(bank));
    assign event_bank[bank] = frame_hist_event.valid && frame_hist_event.bank == 1'(bank);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_bank_q1  <= '0;
      readout_bank_q2  <= '0;
      event_bank_q1    <= '0;
      event_bank_q2    <= '0;
      event_valid_q1   <= 1'b0;
      event_valid_q2   <= 1'b0;
      event_bank_id_q1 <= 1'b0;
      event_bank_id_q2 <= 1'b0;
      event_word_q1    <= '0;
      event_word_q2    <= '0;
    end else begin
      readout_bank_q1  <= readout_bank;
      readout_bank_q2  <= readout_bank_q1;
      event_bank_q1    <= event_bank;
      event_bank_q2    <= event_bank_q1;
      event_valid_q1   <= frame_hist_event.valid;
      event_valid_q2   <= event_valid_q1;
      event_bank_id_q1 <= frame_hist_event.bank;
      event_bank_id_q2 <= event_bank_id_q1;
      event_word_q1    <= frame_hist_event.word;
      event_word_q2    <= event_word_q1;
    end
  end

  // --------------------------------------------------------------------------
  // Bank ownership
  // --------------------------------------------------------------------------

  // An update reads its bank at the event and writes it two cycles later, so
  // the readout and the clear after reset keep off a bank for that long on
  // either side of an event.
  a_event_bank_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (event_bank & (readout_bank | readout_bank_q1 | readout_bank_q2)) == '0)
  else begin
    failures++;
    $error("slr_spad_hist %0d: event to bank %0d within two cycles of its readout", BEAM,
           $sampled(frame_hist_event.bank));
  end

  a_readout_no_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      (readout_bank & (event_bank_q1 | event_bank_q2)) == '0)
  else begin
    failures++;
    $error("slr_spad_hist %0d: readout of a bank with an update in flight", BEAM);
  end

  a_init_no_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hist_init_clear |-> !frame_hist_event.valid && !event_valid_q1 && !event_valid_q2)
  else begin
    failures++;
    $error("slr_spad_hist %0d: event during the bank clear", BEAM);
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_port
    a_one_reader :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rmw_read[bank] && out_read_bank[bank]))
    else begin
      failures++;
      $error("slr_spad_hist %0d: update and readout read bank %0d together", BEAM, bank);
    end

    a_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0({rmw_write[bank], out_clear_bank[bank], read_hist_init_clear}))
    else begin
      failures++;
      $error("slr_spad_hist %0d: two writers on bank %0d", BEAM, bank);
    end
  end

  // --------------------------------------------------------------------------
  // Update latency
  // --------------------------------------------------------------------------

  // Every event is written into its bank two cycles after the port
  a_update_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_valid_s2 == event_valid_q2 && (!rmw_valid_s2
      || (rmw_bank_s2 == event_bank_id_q2 && rmw_word_s2 == event_word_q2)))
  else begin
    failures++;
    $error("slr_spad_hist %0d: write %0b bank %0d word %0d, event %0b bank %0d word %0d", BEAM,
           $sampled(rmw_valid_s2), $sampled(rmw_bank_s2), $sampled(rmw_word_s2),
           $sampled(event_valid_q2), $sampled(event_bank_id_q2), $sampled(event_word_q2));
  end

  // --------------------------------------------------------------------------
  // Count shadow
  // --------------------------------------------------------------------------

  // Counts as the events, clears and reads at the ports imply them. A word is
  // known once it has been cleared, and a reset forgets every word, because
  // it drops the updates in flight.
  word_counts_t                   shadow_q        [BANKS][BANK_WORDS];
  bit                             shadow_known_q  [BANKS][BANK_WORDS];
  word_counts_t                   write_expect_q1;
  word_counts_t                   write_expect_q2;
  bit                             write_known_q1;
  bit                             write_known_q2;
  word_counts_t                   read_expect_q1;
  word_counts_t                   read_expect_q2;
  bit                             read_known_q1;
  bit                             read_known_q2;
  logic                           read_bank_q1;
  logic                           read_bank_q2;
  logic         [WORD_ADDR_W-1:0] read_word_q1;
  logic         [WORD_ADDR_W-1:0] read_word_q2;

  function automatic word_counts_t count_event(word_counts_t counts, logic [LANE_W-1:0] lane);
    word_counts_t result;
    result = counts;
    if (result[lane] != COUNT_FULL) begin
      result[lane] = result[lane] + 1'b1;
    end
    return result;
  endfunction

  initial begin
    write_known_q1 = 1'b0;
    write_known_q2 = 1'b0;
    read_known_q1  = 1'b0;
    read_known_q2  = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int word = 0; word < BANK_WORDS; word++) begin
        shadow_known_q[bank][word] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_known_q1 <= 1'b0;
      write_known_q2 <= 1'b0;
      read_known_q1  <= 1'b0;
      read_known_q2  <= 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int word = 0; word < BANK_WORDS; word++) begin
          shadow_known_q[bank][word] <= 1'b0;
        end
      end
    end else begin
      // Read, before a clear of the same cycle
      read_known_q1  <= out_read && shadow_known_q[read_hist_rd_cmd.bank][read_hist_rd_cmd.word];
      read_expect_q1 <= shadow_q[read_hist_rd_cmd.bank][read_hist_rd_cmd.word];
      read_known_q2  <= read_known_q1;
      read_expect_q2 <= read_expect_q1;
      read_bank_q1   <= read_hist_rd_cmd.bank;
      read_word_q1   <= read_hist_rd_cmd.word;
      read_bank_q2   <= read_bank_q1;
      read_word_q2   <= read_word_q1;

      // Event
      write_known_q1  <= frame_hist_event.valid
          && shadow_known_q[frame_hist_event.bank][frame_hist_event.word];
      write_expect_q1 <= count_event(shadow_q[frame_hist_event.bank][frame_hist_event.word],
                                     frame_hist_event.lane);
      write_known_q2  <= write_known_q1;
      write_expect_q2 <= write_expect_q1;
      if (frame_hist_event.valid) begin
        shadow_q[frame_hist_event.bank][frame_hist_event.word] <= count_event(
            shadow_q[frame_hist_event.bank][frame_hist_event.word], frame_hist_event.lane);
      end

      // Clears
      if (out_clear) begin
        shadow_q[read_hist_clr_cmd.bank][read_hist_clr_cmd.word]       <= '0;
        shadow_known_q[read_hist_clr_cmd.bank][read_hist_clr_cmd.word] <= 1'b1;
      end
      if (read_hist_init_clear) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          shadow_q[bank][read_hist_init_word]       <= '0;
          shadow_known_q[bank][read_hist_init_word] <= 1'b1;
        end
      end
    end
  end

  a_write_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_valid_s2 && write_known_q2 |-> rmw_data_s2 == write_expect_q2)
  else begin
    failures++;
    $error("slr_spad_hist %0d: bank %0d word %0d written %h, expected %h", BEAM,
           $sampled(rmw_bank_s2), $sampled(rmw_word_s2), $sampled(rmw_data_s2),
           $sampled(write_expect_q2));
  end

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_known_q2 |-> hist_read_data == read_expect_q2)
  else begin
    failures++;
    $error("slr_spad_hist %0d: read of bank %0d word %0d gave %h, expected %h", BEAM,
           $sampled(read_bank_q2), $sampled(read_word_q2), $sampled(hist_read_data),
           $sampled(read_expect_q2));
  end

  // The word read stays on hist_read_data until the next read of this beam
  a_read_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$past(read_hist_rd_cmd.valid && read_hist_rd_cmd.beam == BEAM_W'(BEAM), 2) |->
      $stable(hist_read_data))
  else begin
    failures++;
    $error("slr_spad_hist %0d: read data changed with no read two cycles before", BEAM);
  end

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  logic event_like_q1;
  logic event_like_q2;
  logic event_on_full;

  assign event_like_q1 = frame_hist_event.valid && event_valid_q1
      && frame_hist_event.bank == event_bank_id_q1 && frame_hist_event.word == event_word_q1;
  assign event_like_q2 = frame_hist_event.valid && event_valid_q2
      && frame_hist_event.bank == event_bank_id_q2 && frame_hist_event.word == event_word_q2;
  assign event_on_full = frame_hist_event.valid
      && shadow_known_q[frame_hist_event.bank][frame_hist_event.word]
      && shadow_q[frame_hist_event.bank][frame_hist_event.word][frame_hist_event.lane]
      == COUNT_FULL;

  c_same_word_next :
  cover property (@(posedge clk) disable iff (!rst_n) event_like_q1);

  c_same_word_second :
  cover property (@(posedge clk) disable iff (!rst_n) event_like_q2 && !event_like_q1);

  c_same_word_other_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_hist_event.valid && event_valid_q1 && frame_hist_event.bank != event_bank_id_q1
      && frame_hist_event.word == event_word_q1);

  c_count_full :
  cover property (@(posedge clk) disable iff (!rst_n) event_on_full);

  c_read_clear_same_word :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_read && out_clear && read_hist_rd_cmd.bank == read_hist_clr_cmd.bank
      && read_hist_rd_cmd.word == read_hist_clr_cmd.word);

  c_update_beside_readout :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_hist_event.valid && readout_bank[!frame_hist_event.bank]);

endmodule

bind slr_spad_hist slr_spad_hist_chk #(.BEAM(BEAM)) u_slr_spad_hist_chk (.*);

/* verilator lint_on SYNCASYNCNET */
