// ============================================================================
// tb_spad_pileup.sv : pile-up correction unit testbench
// ============================================================================

module tb_spad_pileup;

  import slr_spad_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam longint CYCLE_LIMIT = 4_000_000;
  localparam int LATENCY_MAX = 24;
  localparam int WAIT_LIMIT = 1000;
  localparam int QUIET_CYCLES = 64;
  localparam real ONE_64TH = 1024.0;
  localparam real RELATIVE = 1.0e-3;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------

  logic                clk;
  logic                rst_n;
  spad_hist_desc_t     read_desc;
  spad_raw_item_t      read_pileup_item;
  spad_corr_item_t     pileup_pack_item;
  spad_pileup_counts_t pileup_regs_counts;
  longint              cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  slr_spad_pileup u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_desc         (read_desc),
      .read_pileup_item  (read_pileup_item),
      .pileup_pack_item  (pileup_pack_item),
      .pileup_regs_counts(pileup_regs_counts)
  );

  // --------------------------------------------------------------------------
  // Expected items
  // --------------------------------------------------------------------------

  typedef struct {
    int                             kind;
    bit                             last;
    int                             beam;
    logic [WORD_BINS-1:0][CORR_W-1:0] values;
    int                             classes[4];
    real                            reference[WORD_BINS];
  } expect_t;

  expect_t expected        [$];
  longint  input_cycle     [$];
  int      out_index = 0;
  int      sent_items = 0;
  int      errors = 0;
  int      checks = 0;
  int      float_checks = 0;
  int      latency = -1;
  longint  first_header_cycle = -1;
  longint  saturated_total = 0;
  longint  full_total = 0;
  longint  saturated_expected;
  longint  full_expected;
  string   vectors;

  function automatic bit skip_line(string line);
    return line.len() == 0 || line.substr(0, 0) == "#" || line == "\n";
  endfunction

  task automatic load_expected();
    int    fd;
    string line;
    int    count;
    expect_t item;
    int    kind, last, beam;
    logic [CORR_W-1:0] v0, v1, v2, v3;
    int    c0, c1, c2, c3;
    real   r0, r1, r2, r3;

    fd = $fopen({vectors, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_spad_pileup: cannot open %s/expected.txt", vectors);
    while ($fgets(line, fd) > 0) begin
      if (skip_line(line)) continue;
      count = $sscanf(line, "%d %d %h %h %h %h %h %d %d %d %d %f %f %f %f", kind, last, beam,
                      v0, v1, v2, v3, c0, c1, c2, c3, r0, r1, r2, r3);
      if (count != 15) $fatal(1, "tb_spad_pileup: unparsed expected line: %s", line);
      item.kind         = kind;
      item.last         = last[0];
      item.beam         = beam;
      item.values       = {v3, v2, v1, v0};
      item.classes      = '{c0, c1, c2, c3};
      item.reference    = '{r0, r1, r2, r3};
      expected.push_back(item);
    end
    $fclose(fd);

    fd = $fopen({vectors, "/totals.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_spad_pileup: cannot open %s/totals.txt", vectors);
    if ($fscanf(fd, "saturated %d\nfull %d", saturated_expected, full_expected) != 2)
      $fatal(1, "tb_spad_pileup: unparsed totals.txt");
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // Input monitor
  // --------------------------------------------------------------------------

  // Every item but a guard word comes out, so its input cycle is queued.
  always @(posedge clk) begin
    if (rst_n && read_pileup_item.valid) begin
      if (!(read_pileup_item.kind == ITEM_WORD && read_pileup_item.guard)) begin
        input_cycle.push_back(cycle);
        if (first_header_cycle < 0 && read_pileup_item.kind == ITEM_HEADER) begin
          first_header_cycle = cycle;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output checks
  // --------------------------------------------------------------------------

  task automatic check_item();
    expect_t want;
    longint  sent;
    real     value;
    real     limit;

    if (out_index >= expected.size()) begin
      $error("tb_spad_pileup: output item with none expected, cycle %0d", cycle);
      errors++;
      return;
    end
    want = expected[out_index];
    sent = input_cycle.pop_front();
    if (latency < 0) begin
      latency = int'(cycle - first_header_cycle);
      if (pileup_pack_item.kind != ITEM_HEADER || latency < 1 || latency > LATENCY_MAX) begin
        $error("tb_spad_pileup: first output (kind %0d) %0d cycles after the first header",
               pileup_pack_item.kind, latency);
        errors++;
      end
    end
    if (cycle - sent != longint'(latency)) begin
      $error("tb_spad_pileup: item %0d out %0d cycles after its input, latency is %0d",
             out_index, cycle - sent, latency);
      errors++;
    end
    if (int'(pileup_pack_item.kind) != want.kind || pileup_pack_item.last != want.last ||
        int'(pileup_pack_item.beam) != want.beam) begin
      $error("tb_spad_pileup: item %0d kind %0d last %0d beam %0d, expected %0d %0d %0d",
             out_index, pileup_pack_item.kind, pileup_pack_item.last,
             pileup_pack_item.beam, want.kind, want.last, want.beam);
      errors++;
    end
    if (want.kind == int'(ITEM_WORD)) begin
      for (int lane = 0; lane < WORD_BINS; lane++) begin
        checks++;
        if (pileup_pack_item.values[lane] !== want.values[lane]) begin
          $error("tb_spad_pileup: item %0d beam %0d lane %0d value %h, expected %h, cycle %0d",
                 out_index, want.beam, lane, pileup_pack_item.values[lane],
                 want.values[lane], cycle);
          errors++;
        end
        if (want.reference[lane] >= 0.0) begin
          float_checks++;
          value = real'(pileup_pack_item.values[lane]);
          limit = want.reference[lane] * RELATIVE;
          if (limit < ONE_64TH) limit = ONE_64TH;
          if (value - want.reference[lane] > limit || want.reference[lane] - value > limit) begin
            $error("tb_spad_pileup: item %0d lane %0d value %0.3f, float64 %0.3f (UQ16.16)",
                   out_index, lane, value, want.reference[lane]);
            errors++;
          end
        end
      end
    end
    if (want.kind == int'(ITEM_TRAILER)) begin
      checks++;
      if (int'(pileup_pack_item.classes.no_info) != want.classes[0] ||
          int'(pileup_pack_item.classes.saturated) != want.classes[1] ||
          int'(pileup_pack_item.classes.negative) != want.classes[2] ||
          int'(pileup_pack_item.classes.full) != want.classes[3]) begin
        $error("tb_spad_pileup: item %0d beam %0d classes %0d %0d %0d %0d, expected %0d %0d %0d %0d",
               out_index, want.beam,
               pileup_pack_item.classes.no_info, pileup_pack_item.classes.saturated,
               pileup_pack_item.classes.negative, pileup_pack_item.classes.full,
               want.classes[0], want.classes[1], want.classes[2], want.classes[3]);
        errors++;
      end
    end
    out_index++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (pileup_pack_item.valid) check_item();
      saturated_total += longint'(pileup_regs_counts.saturated);
      full_total      += longint'(pileup_regs_counts.full);
    end
  end

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      read_pileup_item.valid <= 1'b0;
    end
  endtask

  task automatic wait_outputs();
    int waited = 0;
    @(posedge clk);
    read_pileup_item.valid <= 1'b0;
    while (out_index < sent_items && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (out_index < sent_items) begin
      $error("tb_spad_pileup: %0d of %0d items out after %0d cycles", out_index, sent_items,
             WAIT_LIMIT);
      errors++;
    end
  endtask

  task automatic drive_desc(string line);
    int              count;
    int              shots, cfg_shots, mode, dead, bin_count, shift, mask;
    logic [SEQ_W-1:0] seq;
    int              pregate[16];
    spad_hist_desc_t desc;
    logic [$bits(spad_hist_desc_t)-1:0] noise;

    count = $sscanf(line, "desc %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                    shots, cfg_shots, mode, dead, bin_count, shift, mask, seq, pregate[0], pregate[1],
                    pregate[2], pregate[3], pregate[4], pregate[5], pregate[6], pregate[7],
                    pregate[8], pregate[9], pregate[10], pregate[11], pregate[12], pregate[13],
                    pregate[14], pregate[15]);
    if (count != 8 + BEAMS) $fatal(1, "tb_spad_pileup: unparsed line: %s", line);
    for (int i = 0; i < $bits(spad_hist_desc_t); i++) noise[i] = 1'($urandom);
    desc               = spad_hist_desc_t'(noise);
    desc.seq_first     = seq;
    desc.shots         = SHOTS_W'(shots);
    desc.short_hist    = (shots != cfg_shots);
    desc.cfg.shots     = SHOTS_W'(cfg_shots);
    desc.cfg.mode      = spad_mode_e'(mode);
    desc.cfg.dead_bins = DEAD_W'(dead);
    desc.cfg.num_bins  = NUM_BINS_W'(bin_count);
    desc.cfg.bin_shift = SHIFT_W'(shift);
    desc.cfg.beam_mask = BEAMS'(mask);
    for (int beam = 0; beam < BEAMS; beam++) desc.pregate[beam] = PREGATE_W'(pregate[beam]);
    read_desc <= desc;
  endtask

  task automatic drive_item(string line);
    int           count;
    int           kind, guard, last, beam;
    logic [WORD_W-1:0] counts;
    spad_raw_item_t item;

    count = $sscanf(line, "item %d %d %d %h %h", kind, guard, last, beam, counts);
    if (count != 5) $fatal(1, "tb_spad_pileup: unparsed line: %s", line);
    item        = '0;
    item.valid  = 1'b1;
    item.kind   = spad_item_e'(kind);
    item.guard  = guard[0];
    item.last   = last[0];
    item.beam   = BEAM_W'(beam);
    item.counts = counts;
    @(posedge clk);
    read_pileup_item <= item;
    if (!(kind == int'(ITEM_WORD) && guard != 0)) sent_items++;
  endtask

  task automatic run_items();
    int    fd;
    string line;
    string command;
    int    cycles;

    fd = $fopen({vectors, "/items.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_spad_pileup: cannot open %s/items.txt", vectors);
    while ($fgets(line, fd) > 0) begin
      if (skip_line(line)) continue;
      void'($sscanf(line, "%s", command));
      if (command == "item") begin
        drive_item(line);
      end else if (command == "idle") begin
        if ($sscanf(line, "idle %d", cycles) != 1) $fatal(1, "tb_spad_pileup: %s", line);
        idle(cycles);
      end else if (command == "wait") begin
        wait_outputs();
      end else if (command == "desc") begin
        @(posedge clk);
        read_pileup_item.valid <= 1'b0;
        drive_desc(line);
      end else begin
        $fatal(1, "tb_spad_pileup: unknown command: %s", line);
      end
    end
    $fclose(fd);
    wait_outputs();
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $fatal(1, "tb_spad_pileup: +vectors=DIR is required");
    end
    load_expected();
    rst_n            = 1'b0;
    read_desc        = '0;
    read_pileup_item = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    run_items();
    idle(QUIET_CYCLES);

    if (out_index != expected.size()) begin
      $error("tb_spad_pileup: %0d of %0d expected items came out", out_index, expected.size());
      errors++;
    end
    if (saturated_total != saturated_expected || full_total != full_expected) begin
      $error("tb_spad_pileup: counts give %0d saturated and %0d full bins, expected %0d and %0d",
             saturated_total, full_total, saturated_expected, full_expected);
      errors++;
    end
    $display("tb_spad_pileup: %0d items, %0d checks, %0d bins against float64, latency %0d",
             out_index, checks, float_checks, latency);
    if (errors == 0 && checks > 0 && float_checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("tb_spad_pileup: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    wait (cycle >= CYCLE_LIMIT);
    $error("tb_spad_pileup: cycle limit of %0d reached", CYCLE_LIMIT);
    $finish;
  end

endmodule
