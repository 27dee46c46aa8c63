// ============================================================================
// tb_spad_hist.sv : SPAD histogram memory unit testbench
// ============================================================================

module tb_spad_hist;

  import slr_spad_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam longint CYCLE_LIMIT = 2_000_000;
  localparam int DUT_BEAM = BEAMS - 1;
  localparam int BANKS = 2;
  localparam int COUNT_MAX = 2 ** COUNT_W - 1;
  localparam int SLOTS = HIST_READ_LATENCY + 2;
  // Cycles that the readout and the events keep between them on one bank
  localparam int BANK_GAP = 3;
  localparam int PHASES = 14;
  localparam int SATURATION_PHASE = 5;
  localparam int RESET_PHASE = 9;
  localparam int SATURATION_EVENTS = COUNT_MAX + 3000;

  typedef enum int {
    PATTERN_RANDOM,
    PATTERN_SAME_BIN,
    PATTERN_SAME_WORD,
    PATTERN_TWO_WORDS,
    PATTERN_THREE_WORDS,
    PATTERN_FEW_WORDS,
    PATTERN_COUNT
  } pattern_e;

  typedef logic [WORD_BINS-1:0][COUNT_W-1:0] word_counts_t;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------

  logic                   clk;
  logic                   rst_n;
  spad_bin_event_t        frame_hist_event;
  spad_word_cmd_t         read_hist_rd_cmd;
  spad_word_cmd_t         read_hist_clr_cmd;
  logic                   read_hist_init_clear;
  logic [WORD_ADDR_W-1:0] read_hist_init_word;
  logic [     WORD_W-1:0] hist_read_data;
  longint                 cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  slr_spad_hist #(
      .BEAM(DUT_BEAM)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .frame_hist_event    (frame_hist_event),
      .read_hist_rd_cmd    (read_hist_rd_cmd),
      .read_hist_clr_cmd   (read_hist_clr_cmd),
      .read_hist_init_clear(read_hist_init_clear),
      .read_hist_init_word (read_hist_init_word),
      .hist_read_data      (hist_read_data)
  );

  // --------------------------------------------------------------------------
  // Reference counts
  // --------------------------------------------------------------------------

  int           model_count  [BANKS][BANK_WORDS][WORD_BINS];
  bit           model_known  [BANKS][BANK_WORDS];

  // Expected read data by the cycle in which it is due
  bit           expect_valid [SLOTS];
  bit           expect_known [SLOTS];
  word_counts_t expect_data  [SLOTS];
  longint       expect_cycle [SLOTS];

  int           errors;
  int           reads_compared;
  int           events_driven;
  int           saturated_events;
  int           same_word_next;
  int           same_word_second;
  int           same_word_other_bank;
  int           same_cycle_clears;
  int           foreign_commands;
  int           swaps;
  int           init_clears;
  int           unknown_reads;

  function automatic word_counts_t model_word(logic bank, int word);
    word_counts_t counts;
    for (int lane = 0; lane < WORD_BINS; lane++) begin
      counts[lane] = COUNT_W'(model_count[bank][word][lane]);
    end
    return counts;
  endfunction

  function automatic void model_clear(logic bank, int word);
    for (int lane = 0; lane < WORD_BINS; lane++) begin
      model_count[bank][word][lane] = 0;
    end
    model_known[bank][word] = 1'b1;
  endfunction

  function automatic void model_forget();
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int word = 0; word < BANK_WORDS; word++) begin
        model_known[bank][word] = 1'b0;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      expect_valid[slot] = 1'b0;
    end
  endfunction

  // Read data against the reference, in the cycle it is due
  always @(posedge clk) begin
    int slot;
    slot = int'(cycle % longint'(SLOTS));
    if (rst_n && expect_valid[slot] && expect_cycle[slot] == cycle) begin
      expect_valid[slot] = 1'b0;
      if (!expect_known[slot]) begin
        unknown_reads++;
      end else begin
        reads_compared++;
        if (hist_read_data !== expect_data[slot]) begin
          errors++;
          $error("tb_spad_hist: cycle %0d read data %h, expected %h", cycle, hist_read_data,
                 expect_data[slot]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus of one cycle
  // --------------------------------------------------------------------------

  spad_bin_event_t        next_event;
  spad_word_cmd_t         next_read;
  spad_word_cmd_t         next_clear;
  logic                   next_init;
  logic [WORD_ADDR_W-1:0] next_init_word;
  longint                 stim_cycle;
  spad_bin_event_t        event_history  [2];

  function automatic void stim_idle();
    next_event     = '0;
    next_read      = '0;
    next_clear     = '0;
    next_init      = 1'b0;
    next_init_word = '0;
  endfunction

  function automatic bit same_place(spad_bin_event_t first, spad_bin_event_t second);
    return first.valid && second.valid && first.bank == second.bank && first.word == second.word;
  endfunction

  // Reference update for the stimulus of cycle now. A read returns the word
  // from before a clear of the same cycle.
  function automatic void model_cycle(longint now);
    if (next_read.valid && int'(next_read.beam) == DUT_BEAM) begin
      int slot;
      slot               = int'((now + longint'(HIST_READ_LATENCY)) % longint'(SLOTS));
      expect_valid[slot] = 1'b1;
      expect_cycle[slot] = now + longint'(HIST_READ_LATENCY);
      expect_known[slot] = model_known[next_read.bank][next_read.word];
      expect_data[slot]  = model_word(next_read.bank, int'(next_read.word));
    end
    if (next_clear.valid && int'(next_clear.beam) == DUT_BEAM) begin
      if (next_read.valid && int'(next_read.beam) == DUT_BEAM && next_read.bank == next_clear.bank
          && next_read.word == next_clear.word) begin
        same_cycle_clears++;
      end
      model_clear(next_clear.bank, int'(next_clear.word));
    end
    if (next_event.valid) begin
      int count;
      events_driven++;
      count = model_count[next_event.bank][next_event.word][next_event.lane];
      if (count == COUNT_MAX) begin
        saturated_events++;
      end else begin
        model_count[next_event.bank][next_event.word][next_event.lane] = count + 1;
      end
      if (same_place(next_event, event_history[0])) begin
        same_word_next++;
      end else if (same_place(next_event, event_history[1])) begin
        same_word_second++;
      end
      if (event_history[0].valid && event_history[0].bank != next_event.bank
          && event_history[0].word == next_event.word) begin
        same_word_other_bank++;
      end
    end
    event_history[1] = event_history[0];
    event_history[0] = next_event;
    if (next_init) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        model_clear(1'(bank), int'(next_init_word));
      end
    end
  endfunction

  // Drives the planned stimulus for one cycle and clears the plan
  task automatic step();
    @(posedge clk);
    stim_cycle = cycle + 1;
    frame_hist_event     <= next_event;
    read_hist_rd_cmd     <= next_read;
    read_hist_clr_cmd    <= next_clear;
    read_hist_init_clear <= next_init;
    read_hist_init_word  <= next_init_word;
    if (rst_n) begin
      model_cycle(stim_cycle);
    end
    stim_idle();
  endtask

  // --------------------------------------------------------------------------
  // Event patterns
  // --------------------------------------------------------------------------

  pattern_e               pattern;
  int                     pattern_left;
  int                     pattern_rate;
  int                     pattern_step;
  logic [WORD_ADDR_W-1:0] pattern_word   [3];
  logic [     LANE_W-1:0] pattern_lane;

  function automatic logic [WORD_ADDR_W-1:0] random_word();
    // Low words, as a narrow return gives, half of the time
    if ($urandom_range(0, 1) == 0) begin
      return WORD_ADDR_W'($urandom_range(0, 3));
    end
    return WORD_ADDR_W'($urandom_range(0, BANK_WORDS - 1));
  endfunction

  function automatic void new_pattern();
    pattern      = pattern_e'($urandom_range(0, PATTERN_COUNT - 1));
    pattern_left = $urandom_range(1, 48);
    pattern_rate = ($urandom_range(0, 3) == 0) ? $urandom_range(30, 90) : 100;
    pattern_step = 0;
    pattern_lane = LANE_W'($urandom);
    for (int index = 0; index < 3; index++) begin
      pattern_word[index] = random_word();
    end
  endfunction

  // Next event of the stream into the given bank, or none
  function automatic spad_bin_event_t make_event(logic bank);
    spad_bin_event_t result;
    result = '0;
    if (pattern_left == 0) begin
      new_pattern();
    end
    pattern_left--;
    if ($urandom_range(1, 100) > pattern_rate) begin
      return result;
    end
    result.valid = 1'b1;
    result.bank  = bank;
    result.lane  = LANE_W'($urandom);
    case (pattern)
      PATTERN_SAME_BIN: begin
        result.word = pattern_word[0];
        result.lane = pattern_lane;
      end
      PATTERN_SAME_WORD: result.word = pattern_word[0];
      PATTERN_TWO_WORDS: result.word = pattern_word[pattern_step%2];
      PATTERN_THREE_WORDS: result.word = pattern_word[pattern_step%3];
      PATTERN_FEW_WORDS: result.word = pattern_word[$urandom_range(0, 2)];
      default: result.word = random_word();
    endcase
    pattern_step++;
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Readout of the closed bank
  // --------------------------------------------------------------------------

  // Reads one word a cycle at a random rate, as credits allow, and clears
  // each word a fixed number of cycles after its read.
  bit                     readout_active;
  logic                   readout_bank;
  longint                 readout_start;
  int                     readout_next;
  int                     readout_lag;
  int                     readout_rate;
  longint                 readout_last;
  longint                 clear_due      [$];
  int                     clear_word     [$];

  function automatic void readout_begin(logic bank, longint start);
    readout_active = 1'b1;
    readout_bank   = bank;
    readout_start  = start;
    readout_next   = 0;
    readout_lag    = $urandom_range(0, 3);
    readout_rate   = ($urandom_range(0, 2) == 0) ? $urandom_range(40, 95) : 100;
    clear_due.delete();
    clear_word.delete();
  endfunction

  function automatic void readout_plan(longint now);
    if (readout_active && now >= readout_start) begin
      if (readout_next < BANK_WORDS && $urandom_range(1, 100) <= readout_rate) begin
        next_read.valid = 1'b1;
        next_read.beam  = BEAM_W'(DUT_BEAM);
        next_read.bank  = readout_bank;
        next_read.word  = WORD_ADDR_W'(readout_next);
        clear_due.push_back(now + longint'(readout_lag));
        clear_word.push_back(readout_next);
        readout_next++;
        readout_last = now;
      end
      if (clear_due.size() > 0 && clear_due[0] == now) begin
        next_clear.valid = 1'b1;
        next_clear.beam  = BEAM_W'(DUT_BEAM);
        next_clear.bank  = readout_bank;
        next_clear.word  = WORD_ADDR_W'(clear_word[0]);
        void'(clear_due.pop_front());
        void'(clear_word.pop_front());
        readout_last = now;
      end
      if (readout_next == BANK_WORDS && clear_due.size() == 0) begin
        readout_active = 1'b0;
      end
    end

    // Commands to other beams, which the unit ignores
    if (!next_read.valid && $urandom_range(0, 7) == 0) begin
      next_read.valid = 1'b1;
      next_read.beam  = BEAM_W'($urandom_range(0, DUT_BEAM - 1));
      next_read.bank  = 1'($urandom);
      next_read.word  = WORD_ADDR_W'($urandom);
      foreign_commands++;
    end
    if (!next_clear.valid && $urandom_range(0, 7) == 0) begin
      next_clear.valid = 1'b1;
      next_clear.beam  = BEAM_W'($urandom_range(0, DUT_BEAM - 1));
      next_clear.bank  = 1'($urandom);
      next_clear.word  = WORD_ADDR_W'($urandom);
      foreign_commands++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------

  logic acc_bank;
  logic trail_bank;
  int   trail_left;

  // Clear of both banks after reset, one word a cycle
  task automatic init_clear();
    for (int word = 0; word < BANK_WORDS; word++) begin
      next_init      = 1'b1;
      next_init_word = WORD_ADDR_W'(word);
      readout_plan(stim_cycle + 1);
      step();
    end
    init_clears++;
  endtask

  // Asynchronous reset in the middle of a cycle, with events still arriving
  task automatic reset_unit(int cycles);
    if ($urandom_range(0, 1) == 0) begin
      #2;
    end else begin
      @(negedge clk);
    end
    rst_n = 1'b0;
    model_forget();
    readout_active = 1'b0;
    clear_due.delete();
    clear_word.delete();
    for (int index = 0; index < cycles; index++) begin
      next_event = make_event(1'($urandom));
      step();
    end
    step();
    #1 rst_n = 1'b1;
    step();
  endtask

  // Accumulates into acc_bank for at least length cycles while the readout
  // empties the other bank, and keeps BANK_GAP cycles after its last command
  task automatic accumulate(int length, bit saturate);
    int cycles;
    int hot_word;
    int hot_lane;
    cycles   = 0;
    hot_word = $urandom_range(0, BANK_WORDS - 1);
    hot_lane = $urandom_range(0, WORD_BINS - 1);
    while (cycles < length || readout_active
        || stim_cycle + 1 < readout_last + longint'(BANK_GAP)) begin
      logic bank;
      bank = acc_bank;
      if (trail_left > 0) begin
        trail_left--;
        if ($urandom_range(0, 1) == 0) begin
          bank = trail_bank;
        end
      end
      next_event = make_event(bank);
      if (saturate && cycles < length && $urandom_range(0, 9) != 0) begin
        next_event.valid = 1'b1;
        next_event.bank  = bank;
        next_event.word  = WORD_ADDR_W'(hot_word);
        next_event.lane  = LANE_W'(hot_lane);
      end
      readout_plan(stim_cycle + 1);
      step();
      cycles++;
    end
  endtask

  // Closes acc_bank as the frame unit does: a few of its events may still
  // follow, and its readout starts after the drain.
  task automatic swap_banks();
    int gap;
    trail_bank = acc_bank;
    trail_left = $urandom_range(0, 4);
    acc_bank   = !acc_bank;
    gap        = $urandom_range(BANK_GAP, DRAIN_CYCLES);
    readout_begin(trail_bank, stim_cycle + longint'(trail_left) + longint'(gap));
    swaps++;
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  initial begin
    int failures;

    errors               = 0;
    reads_compared       = 0;
    events_driven        = 0;
    saturated_events     = 0;
    same_word_next       = 0;
    same_word_second     = 0;
    same_word_other_bank = 0;
    same_cycle_clears    = 0;
    foreign_commands     = 0;
    swaps                = 0;
    init_clears          = 0;
    unknown_reads        = 0;
    readout_active       = 1'b0;
    readout_last         = 0;
    trail_left           = 0;
    trail_bank           = 1'b0;
    acc_bank             = 1'b0;
    pattern_left         = 0;
    stim_cycle           = 0;
    event_history[0]     = '0;
    event_history[1]     = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int word = 0; word < BANK_WORDS; word++) begin
        for (int lane = 0; lane < WORD_BINS; lane++) begin
          model_count[bank][word][lane] = 0;
        end
      end
    end
    model_forget();
    stim_idle();

    frame_hist_event     = '0;
    read_hist_rd_cmd     = '0;
    read_hist_clr_cmd    = '0;
    read_hist_init_clear = 1'b0;
    read_hist_init_word  = '0;
    rst_n                = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    step();

    init_clear();
    repeat ($urandom_range(1, 4)) step();

    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase == RESET_PHASE) begin
        reset_unit($urandom_range(1, 4));
        init_clear();
        acc_bank   = 1'b0;
        trail_left = 0;
      end
      if (phase == SATURATION_PHASE) begin
        accumulate(SATURATION_EVENTS * 10 / 9, 1'b1);
      end else begin
        accumulate($urandom_range(BANK_WORDS, 6 * BANK_WORDS), 1'b0);
      end
      swap_banks();
    end

    // Readout of the last histogram
    accumulate(0, 1'b0);
    repeat (SLOTS) step();

    // Every case that the test claims to cover was driven
    if (reads_compared < (PHASES - 1) * BANK_WORDS || saturated_events == 0 || same_word_next < 100
        || same_word_second < 100 || same_word_other_bank == 0 || same_cycle_clears == 0
        || foreign_commands == 0 || init_clears < 2 || unknown_reads != 0) begin
      errors++;
      $error(
          "tb_spad_hist: coverage short: %0d reads, %0d saturated, %0d next, %0d second, %0d other bank, %0d same-cycle clears, %0d foreign, %0d inits, %0d unknown reads",
          reads_compared, saturated_events, same_word_next, same_word_second,
          same_word_other_bank, same_cycle_clears, foreign_commands, init_clears, unknown_reads);
    end

    // Checker failures count as errors
    failures = int'(u_dut.u_slr_spad_hist_chk.failures)
        + int'(u_dut.g_bank[0].u_ram.u_slr_ram_1r1w_chk.failures)
        + int'(u_dut.g_bank[1].u_ram.u_slr_ram_1r1w_chk.failures);

    $display(
        "tb_spad_hist: %0d events (%0d saturated, %0d on the word before, %0d two before), %0d swaps, %0d reads compared, %0d errors, %0d checker failures",
        events_driven, saturated_events, same_word_next, same_word_second, swaps, reads_compared,
        errors, failures);
    if (errors == 0 && failures == 0 && reads_compared > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    wait (cycle >= CYCLE_LIMIT);
    $error("tb_spad_hist: cycle limit of %0d reached", CYCLE_LIMIT);
    $display("TEST FAILED");
    $finish;
  end

endmodule
