// ============================================================================
// test_spad_reset.svh : outputs in reset, first cycle after it, mid-traffic
// ============================================================================

  // Register write, register read, shot start and event all presented in the
  // first cycle after the internal reset; every ready must be high in it.
  // With ENABLE 0 the shot start and the event are ignored (section 4.5).
  task automatic first_cycle_access(input string what);
    logic [DATA_W-1:0] data;
    fork
      axil.write(REG_SHOTS, 32'd3, '1, RESP_OKAY, {what, ": first-cycle write"});
      axil.read(REG_SHOTS, data, RESP_OKAY, {what, ": first-cycle read"});
      begin
        bus_cycle(1'b1, 1'b0, beam_bit(0), codes_at(0, 16'd5));
        if (cycle != reset_end) begin
          `TB_ERROR(("%s: first cycle is %0d, expected %0d", what, cycle, reset_end))
        end
        if (axil.awready !== 1'b1 || axil.wready !== 1'b1 || axil.arready !== 1'b1) begin
          `TB_ERROR(("cycle %0d: %s: readies not high in the first cycle after reset (awready %0b wready %0b arready %0b)",
                     cycle, what, axil.awready, axil.wready, axil.arready))
        end
        bus_cycle(1'b0, 1'b0, beam_bit(0), codes_at(0, 16'd6));
      end
    join
    if (data !== 32'd1) begin
      `TB_ERROR(("cycle %0d: %s: first-cycle read of SHOTS gave 0x%08h, expected the default 1",
                 cycle, what, data))
    end
    axil.check_read(REG_SHOTS, 32'd3, {what, ": SHOTS after the first-cycle write"});
    axil.check_read(REG_SEQ_NEXT, '0, {what, ": SEQ_NEXT after a shot start while disabled"});
    check_counter(REG_CNT_EVENTS_NO_SHOT, 0, {what, ": events while disabled are ignored"});
    check_counter(REG_CNT_FRAMING, 0, {what, ": shot start while disabled counts nothing"});
  endtask

  // Settings and counters as section 7.2 gives them after reset
  task automatic check_defaults(input string what);
    register_t settings[$];
    register_t read_only[$];
    setting_registers(settings);
    read_only_registers(read_only);
    foreach (settings[i]) axil.check_read(settings[i].addr, settings[i].reset_value,
                                          {what, ": ", settings[i].name});
    foreach (read_only[i]) axil.check_read(read_only[i].addr, read_only[i].reset_value,
                                           {what, ": ", read_only[i].name});
  endtask

  // One shot of one histogram (N = 1) with one event per enabled beam in
  // output bin (beam + 1), default settings and ENABLE set
  task automatic one_shot_histogram(output logic [TOD_W-1:0] tod_first);
    logic [BEAMS-1:0][CODE_W-1:0] codes;
    for (int b = 0; b < BEAMS; b++) codes[b] = CODE_W'(b + 1);
    tod_first = tod_base + TOD_W'(tod_count);
    bus_cycle(1'b1, 1'b0, '1, codes);
    bus_idle(3);
    bus_cycle(1'b0, 1'b1, '0, '0);
  endtask

  task automatic check_one_shot_histogram(input logic [TOD_W-1:0] tod_first,
                                          input logic [SEQ_W-1:0] seq, input string what);
    int counts[int];
    for (int b = 0; b < BEAMS; b++) begin
      counts.delete();
      counts[b+1] = 1;
      check_raw_packet(b * beats_per_beam(BINS_MAX),
                       expected_header(b, BINS_MAX, 1, '0, seq, tod_first, 1),
                       expected_trailer(b, seq, 0), counts, $sformatf("%s, beam %0d", what, b));
    end
  endtask

  // --------------------------------------------------------------------------
  // reset_ports
  // --------------------------------------------------------------------------
  task automatic test_reset_ports();
    logic [TOD_W-1:0] tod_first;
    int               packet_beats;
    longint           start;

    packet_beats = BEAMS * beats_per_beam(BINS_MAX);

    // Long reset, then every access in the first cycle
    reset_block(16, "first reset");
    first_cycle_access("first reset");

    // Reset while a histogram accumulates: the clear after reset removes its counts
    wait_clear_end("first clear");
    axil.write_ok(REG_CTRL, CTRL_ENABLE, "ENABLE");
    axil.write_ok(REG_SHOTS, 32'd2, "SHOTS 2");
    axil.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, "COMMIT");
    one_shot_histogram(tod_first);
    bus_idle(2);
    axil.check_read(REG_STATUS, STATUS_HIST_OPEN, "STATUS with one of two shots taken");
    reset_block(1, "reset while accumulating");
    axil.check_read(REG_STATUS, STATUS_CLEARING, "STATUS after the reset while accumulating");
    check_defaults("after the reset while accumulating");

    // Reset in the middle of a readout, dropped half way through a cycle
    wait_clear_end("second clear");
    axil.write_ok(REG_CTRL, CTRL_ENABLE, "ENABLE");
    tb_spad.u_beats.forget_beats();
    one_shot_histogram(tod_first);
    bus_idle(16);
    axil.check_read(REG_STATUS, STATUS_READOUT_BUSY, "STATUS.READOUT_BUSY in the readout",
                    STATUS_READOUT_BUSY);
    start = cycle;
    extend_deadline(4000);
    while (beats_seen() < packet_beats / 3 && cycle < start + 4000) next_cycle();
    if (beats_seen() < packet_beats / 3) begin
      `TB_ERROR(("cycle %0d: readout before the reset gave %0d beats", cycle, beats_seen()))
    end
    #3;
    drive.rst_n = 1'b0;
    rst_n       = 1'b0;
    #1;
    if (!outputs_low()) begin
      `TB_ERROR(("cycle %0d: a ready or valid is high 1 ns after rst_n fell mid-cycle",
                 cycle + 1))
    end
    next_cycle();
    apply_reset(2);
    leave_reset("reset in the readout");
    tb_spad.u_beats.forget_beats();
    check_defaults("after the reset in the readout");
    wait_clear_end("third clear");
    if (beats_seen() != 0) begin
      `TB_ERROR(("cycle %0d: %0d beats of the histogram cut by the reset came out after it",
                 cycle, beats_seen()))
    end

    // A clean histogram after the clear, numbered from 0 again
    axil.write_ok(REG_CTRL, CTRL_ENABLE, "ENABLE after the reset in the readout");
    one_shot_histogram(tod_first);
    start = cycle;
    wait_packet_beats(packet_beats, 6000, "histogram after the reset in the readout");
    check_one_shot_histogram(tod_first, 0, "histogram after the reset in the readout");

    // One word per cycle with the ready high: the last trailer within the
    // words of every beam plus the 64 cycles of the first header and 64 more
    if (beats_seen() == packet_beats &&
        tb_spad.u_beats.beats[packet_beats-1].cycle - start >
            longint'(BEAMS * BANK_WORDS) + 128) begin
      `TB_ERROR(("readout of %0d beams x %0d bins took %0d cycles from the shot end, at most %0d",
                 BEAMS, BINS_MAX, tb_spad.u_beats.beats[packet_beats-1].cycle - start,
                 longint'(BEAMS * BANK_WORDS) + 128))
    end else begin
      $display("readout of %0d beams x %0d bins: last trailer %0d cycles after the shot end",
               BEAMS, BINS_MAX, tb_spad.u_beats.beats[packet_beats-1].cycle - start);
    end
    check_counter(REG_CNT_HISTOGRAMS, longint'(BEAMS), "CNT_HISTOGRAMS after one histogram");
    check_counter(REG_CNT_SHOTS, 1, "CNT_SHOTS after one histogram");
    check_counter(REG_CNT_EVENTS_IN, longint'(BEAMS), "CNT_EVENTS_IN after one histogram");
  endtask
