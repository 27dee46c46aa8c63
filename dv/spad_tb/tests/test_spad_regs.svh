// ============================================================================
// test_spad_regs.svh : register map, strobes, commit rules and status
// ============================================================================

  // --------------------------------------------------------------------------
  // Helpers shared by the directed tests
  // --------------------------------------------------------------------------
  longint reset_end;

  function automatic bit outputs_low();
    return axil.quiet() && m_hist_tvalid === 1'b0;
  endfunction

  // The two cycles in which the synchronizer still holds the internal reset.
  // reset_end is the first working cycle.
  task automatic leave_reset(input string what);
    for (int i = 0; i < 2; i++) begin
      next_cycle();
      if (!outputs_low()) begin
        `TB_ERROR(("cycle %0d: %s: a ready or valid is high before the internal reset ends",
                   cycle, what))
      end
    end
    reset_end = cycle + 1;
  endtask

  task automatic reset_block(input longint count, input string what);
    apply_reset(count);
    leave_reset(what);
  endtask

  // CLEARING must hold through the bank clear and drop after it
  task automatic wait_clear_end(input string what);
    if (cycle < reset_end + CLEAR_CYCLES - 8) begin
      wait_cycles(int'(reset_end + CLEAR_CYCLES - 8 - cycle - 1));
      axil.check_read(REG_STATUS, STATUS_CLEARING, {what, ": STATUS.CLEARING near the end of the clear"},
                      STATUS_CLEARING);
    end
    if (cycle < reset_end + CLEAR_CYCLES + CLEAR_MARGIN) begin
      wait_cycles(int'(reset_end + CLEAR_CYCLES + CLEAR_MARGIN - cycle));
    end
    axil.check_read(REG_STATUS, '0, {what, ": STATUS.CLEARING after the clear"}, STATUS_CLEARING);
  endtask

  // One event on beam `beam` in each listed output bin of a raw histogram,
  // given its gate start and a bin shift of 0
  function automatic logic [BEAMS-1:0][CODE_W-1:0] codes_at(int beam, logic [CODE_W-1:0] code);
    logic [BEAMS-1:0][CODE_W-1:0] codes;
    codes       = '0;
    codes[beam] = code;
    return codes;
  endfunction

  function automatic logic [BEAMS-1:0] beam_bit(int beam);
    return BEAMS'(1) << beam;
  endfunction

  task automatic check_counter(input logic [ADDR_W-1:0] addr, input longint value,
                               input string what);
    axil.check_read(addr, DATA_W'(value), what);
  endtask

  // Beats taken since the monitor's list was last emptied
  function automatic int beats_seen();
    return tb_spad.u_beats.beats.size();
  endfunction

  // Waits for `count` beats in the monitor's list, then checks that no more
  // follow in QUIET_CYCLES
  task automatic wait_packet_beats(input int count, input longint limit, input string what);
    longint start;
    start = cycle;
    extend_deadline(limit + QUIET_CYCLES);
    while (beats_seen() < count && cycle - start < limit) next_cycle();
    if (beats_seen() < count) begin
      `TB_ERROR(("cycle %0d: %s: %0d of %0d beats after %0d cycles", cycle, what,
                 beats_seen(), count, limit))
      return;
    end
    wait_cycles(int'(QUIET_CYCLES));
    if (beats_seen() != count) begin
      `TB_ERROR(("cycle %0d: %s: %0d beats, expected %0d", cycle, what, beats_seen(), count))
    end
  endtask

  // Header of a raw histogram of one accepted shot series, fields of
  // section 6.2
  function automatic spad_header_beat_t expected_header(int beam, int num_bins, int shots,
                                                        logic [CODE_W-1:0] gate,
                                                        logic [SEQ_W-1:0] seq,
                                                        logic [TOD_W-1:0] tod,
                                                        int dead_bins);
    spad_header_beat_t header;
    header            = '0;
    header.kind       = KIND_HEADER;
    header.format     = BEAT_FORMAT;
    header.beam       = 4'(beam);
    header.mode       = 2'(MODE_RAW);
    header.bin_shift  = '0;
    header.dead_bins  = 8'(dead_bins);
    header.num_bins   = 11'(num_bins);
    header.shots      = 11'(shots);
    header.dropped    = '0;
    header.gate_start = gate;
    header.seq_first  = seq;
    header.tod_first  = tod;
    return header;
  endfunction

  function automatic spad_trailer_beat_t expected_trailer(int beam, logic [SEQ_W-1:0] seq,
                                                          int pregate);
    spad_trailer_beat_t trailer;
    trailer           = '0;
    trailer.pregate   = 16'(pregate);
    trailer.kind      = KIND_TRAILER;
    trailer.format    = BEAT_FORMAT;
    trailer.beam      = 4'(beam);
    trailer.seq_first = seq;
    return trailer;
  endfunction

  // Compares one packet of the monitor's list, from beat `first`, with a raw
  // histogram whose counts are given per output bin
  task automatic check_raw_packet(input int first, input spad_header_beat_t header,
                                  input spad_trailer_beat_t trailer,
                                  const ref int counts[int], input string what);
    int                     bin_beats;
    logic [HIST_DATA_W-1:0] data;
    logic [HIST_DATA_W-1:0] bin_values;

    bin_beats = int'(header.num_bins) / BEAT_BINS;
    if (beats_seen() < first + bin_beats + 2) begin
      `TB_ERROR(("%s: packet from beat %0d incomplete", what, first))
      return;
    end
    data = tb_spad.u_beats.beats[first].data;
    if (data !== HIST_DATA_W'(header) || tb_spad.u_beats.beats[first].last !== 1'b0) begin
      `TB_ERROR(("%s: header beat %0d\n  got      %s\n  expected %s", what, first,
                 header_text(data), header_text(HIST_DATA_W'(header))))
    end
    for (int q = 0; q < bin_beats; q++) begin
      bin_values = '0;
      for (int r = 0; r < BEAT_BINS; r++) begin
        if (counts.exists(q * BEAT_BINS + r)) begin
          bin_values[32*r+:32] = 32'(counts[q*BEAT_BINS+r]) << CORR_FRAC;
        end
      end
      data = tb_spad.u_beats.beats[first+1+q].data;
      if (data !== bin_values || tb_spad.u_beats.beats[first+1+q].last !== 1'b0) begin
        `TB_ERROR(("%s: bin beat %0d of beam %0d\n  got      %064h\n  expected %064h", what, q,
                   header.beam, data, bin_values))
      end
    end
    data = tb_spad.u_beats.beats[first+1+bin_beats].data;
    if (data !== HIST_DATA_W'(trailer) ||
        tb_spad.u_beats.beats[first+1+bin_beats].last !== 1'b1) begin
      `TB_ERROR(("%s: trailer beat %0d\n  got      %s\n  expected %s", what,
                 first + 1 + bin_beats, trailer_text(data),
                 trailer_text(HIST_DATA_W'(trailer))))
    end
  endtask

  // --------------------------------------------------------------------------
  // regs_access: identification, defaults, fields, strobes, responses
  // --------------------------------------------------------------------------
  task automatic test_regs_access();
    register_t         settings[$];
    register_t         read_only[$];
    logic [ADDR_W-1:0] unmapped[$];

    reset_block(4, "reset");
    axil.check_read(REG_STATUS, STATUS_CLEARING, "STATUS in the clear after reset");

    // Identification
    axil.check_read(REG_ID, SPAD_ID, "ID");
    for (int offset = 1; offset < 4; offset++) begin
      axil.check_read(REG_ID | ADDR_W'(offset), SPAD_ID, "ID, address bits 1:0 ignored");
    end
    axil.check_read(REG_BUILD, BUILD_VALUE, "BUILD");
    axil.check_read(REG_RELEASE, RELEASE_VALUE, "RELEASE");

    // Defaults
    setting_registers(settings);
    read_only_registers(read_only);
    foreach (settings[i]) axil.check_read(settings[i].addr, settings[i].reset_value,
                                          {settings[i].name, " default"});
    foreach (read_only[i]) axil.check_read(read_only[i].addr, read_only[i].reset_value,
                                           {read_only[i].name, " after reset"});

    // Clear after reset
    wait_clear_end("bank clear");
    axil.check_read(REG_STATUS, '0, "STATUS idle after the clear");

    // Unused bits read 0 and ignore writes
    foreach (settings[i]) begin
      if (settings[i].addr == REG_CTRL) continue;
      axil.write_ok(settings[i].addr, '1, {settings[i].name, " all ones"});
      axil.check_read(settings[i].addr, settings[i].mask, {settings[i].name, " fields of all ones"});
      axil.write_ok(settings[i].addr, settings[i].reset_value, {settings[i].name, " restored"});
    end
    axil.write_ok(REG_CTRL, ~(CTRL_ENABLE | CTRL_COMMIT | CTRL_CLEAR_COUNTERS), "CTRL unused bits");
    axil.check_read(REG_CTRL, '0, "CTRL after a write of its unused bits");
    axil.write_ok(REG_CTRL, CTRL_ENABLE, "CTRL.ENABLE");
    axil.check_read(REG_CTRL, CTRL_ENABLE, "CTRL.ENABLE reads back");
    axil.write_ok(REG_CTRL, '0, "CTRL.ENABLE off");
    axil.check_read(REG_CTRL, '0, "CTRL.ENABLE off reads back");

    // Every gate start register apart
    for (int b = 0; b < BEAMS; b++) begin
      axil.write_ok(REG_GATE_START + ADDR_W'(4 * b), DATA_W'(16'h1000 + 16'(b * 16'h111)),
                    $sformatf("GATE_START[%0d]", b));
    end
    for (int b = 0; b < BEAMS; b++) begin
      axil.check_read(REG_GATE_START + ADDR_W'(4 * b), DATA_W'(16'h1000 + 16'(b * 16'h111)),
                      $sformatf("GATE_START[%0d] apart from the others", b));
    end
    for (int b = 0; b < BEAMS; b++) begin
      axil.write_ok(REG_GATE_START + ADDR_W'(4 * b), '0, $sformatf("GATE_START[%0d] restored", b));
    end

    // Byte strobes
    axil.write(REG_SHOTS, 32'hFFFF_FF05, 4'b0001, RESP_OKAY, "SHOTS byte 0");
    axil.check_read(REG_SHOTS, 32'h005, "SHOTS after a write of byte 0");
    axil.write(REG_SHOTS, 32'h0000_0300, 4'b0010, RESP_OKAY, "SHOTS byte 1");
    axil.check_read(REG_SHOTS, 32'h305, "SHOTS after a write of byte 1");
    axil.write(REG_SHOTS, 32'h0000_0000, 4'b0000, RESP_OKAY, "SHOTS no strobe");
    axil.check_read(REG_SHOTS, 32'h305, "SHOTS after a write without strobes");
    axil.write(REG_SHOTS, 32'hFFFF_FFFF, 4'b1100, RESP_OKAY, "SHOTS bytes 2 and 3");
    axil.check_read(REG_SHOTS, 32'h305, "SHOTS after a write of its unused bytes");
    axil.write(REG_GATE_START, 32'h0000_00AB, 4'b0001, RESP_OKAY, "GATE_START[0] byte 0");
    axil.write(REG_GATE_START, 32'h0000_CD00, 4'b0010, RESP_OKAY, "GATE_START[0] byte 1");
    axil.check_read(REG_GATE_START, 32'hCDAB, "GATE_START[0] after two byte writes");
    axil.write(REG_BEAM_MASK, 32'h0, 4'b0001, RESP_OKAY, "BEAM_MASK byte 0");
    axil.check_read(REG_BEAM_MASK, BEAM_MASK_ALL & 32'hFFFF_FF00, "BEAM_MASK after a write of byte 0");
    axil.write(REG_CTRL, CTRL_ENABLE, 4'b0000, RESP_OKAY, "CTRL no strobe");
    axil.check_read(REG_CTRL, '0, "CTRL after a write without strobes");
    axil.write_ok(REG_SHOTS, 32'd1, "SHOTS restored");
    axil.write_ok(REG_GATE_START, 32'd0, "GATE_START[0] restored");
    axil.write_ok(REG_BEAM_MASK, BEAM_MASK_ALL, "BEAM_MASK restored");

    // Read-only registers refuse writes and keep their value
    foreach (read_only[i]) begin
      axil.write(read_only[i].addr, ~read_only[i].reset_value, '1, RESP_SLVERR,
                 {read_only[i].name, " is read-only"});
      axil.check_read(read_only[i].addr, read_only[i].reset_value,
                      {read_only[i].name, " after a refused write"});
    end

    // Unmapped addresses
    unmapped_registers(unmapped);
    foreach (unmapped[i]) begin
      axil.check_read(unmapped[i], '0, $sformatf("unmapped 0x%03h", unmapped[i]), '1, RESP_SLVERR);
      axil.write(unmapped[i], '1, '1, RESP_SLVERR, $sformatf("unmapped 0x%03h", unmapped[i]));
    end
    foreach (settings[i]) axil.check_read(settings[i].addr, settings[i].reset_value,
                                          {settings[i].name, " after the unmapped writes"});
    axil.check_read(REG_STATUS, '0, "STATUS after the refused writes");
  endtask

  // --------------------------------------------------------------------------
  // regs_commit: commit rules, COMMIT_ERR, COMMIT_PENDING and its histogram
  // --------------------------------------------------------------------------
  typedef struct {
    string             name;
    logic [DATA_W-1:0] shots;
    logic [DATA_W-1:0] num_bins;
    logic [DATA_W-1:0] mode;
    logic [DATA_W-1:0] dead_bins;
    logic [DATA_W-1:0] beam_mask;
    bit                accepted;
  } commit_case_t;

  function automatic commit_case_t commit_case(string name, int shots, int num_bins, int mode,
                                               int dead_bins, logic [DATA_W-1:0] beam_mask,
                                               bit accepted);
    commit_case_t entry;
    entry.name      = name;
    entry.shots     = DATA_W'(shots);
    entry.num_bins  = DATA_W'(num_bins);
    entry.mode      = DATA_W'(mode);
    entry.dead_bins = DATA_W'(dead_bins);
    entry.beam_mask = beam_mask;
    entry.accepted  = accepted;
    return entry;
  endfunction

  task automatic write_settings(input commit_case_t entry);
    axil.write_ok(REG_SHOTS, entry.shots, {entry.name, ": SHOTS"});
    axil.write_ok(REG_NUM_BINS, entry.num_bins, {entry.name, ": NUM_BINS"});
    axil.write_ok(REG_MODE, entry.mode, {entry.name, ": MODE"});
    axil.write_ok(REG_DEAD_BINS, entry.dead_bins, {entry.name, ": DEAD_BINS"});
    axil.write_ok(REG_BEAM_MASK, entry.beam_mask, {entry.name, ": BEAM_MASK"});
  endtask

  task automatic test_regs_commit();
    commit_case_t              cases[$];
    logic                      pending;
    int                        counts[int];
    logic [TOD_W-1:0]          tod_first;
    logic [CODE_W-1:0]         gate;
    longint                    close_cycle;
    longint                    header_cycle;
    int                        events;

    reset_block(4, "reset");
    wait_clear_end("bank clear");

    // Rules of section 7.3, each broken once, and the edges that keep them
    cases.push_back(commit_case("SHOTS 0", 0, BINS_MAX, 0, 1, BEAM_MASK_ALL, 1'b0));
    cases.push_back(commit_case("SHOTS above the largest N", SHOTS_MAX + 1, BINS_MAX, 0, 1,
                                BEAM_MASK_ALL, 1'b0));
    cases.push_back(commit_case("NUM_BINS 0", 1, 0, 0, 1, BEAM_MASK_ALL, 1'b0));
    cases.push_back(commit_case("NUM_BINS below the smallest", 1, BINS_MIN - 8, 0, 1,
                                BEAM_MASK_ALL, 1'b0));
    cases.push_back(commit_case("NUM_BINS above the bank", 1, BINS_MAX + 8, 0, 1, BEAM_MASK_ALL,
                                1'b0));
    cases.push_back(commit_case("NUM_BINS not a multiple of 8", 1, BINS_MIN + 4, 0, 1,
                                BEAM_MASK_ALL, 1'b0));
    cases.push_back(commit_case("MODE 3", 1, BINS_MAX, 3, 1, BEAM_MASK_ALL, 1'b0));
    cases.push_back(commit_case("DEAD_BINS 0 in dead-time mode", 1, BINS_MAX - 8, 1, 0,
                                BEAM_MASK_ALL, 1'b0));
    cases.push_back(commit_case("guard beyond the bank", 1, BINS_MAX, 1, 1, BEAM_MASK_ALL, 1'b0));
    cases.push_back(commit_case("guard of 12 beyond the bank", 1, BINS_MAX - 8, 1, 9,
                                BEAM_MASK_ALL, 1'b0));
    cases.push_back(commit_case("BEAM_MASK 0", 1, BINS_MAX, 0, 1, '0, 1'b0));
    cases.push_back(commit_case("guard filling the bank", 1, BINS_MAX - 8, 1, 8, BEAM_MASK_ALL,
                                1'b1));
    cases.push_back(commit_case("DEAD_BINS 0 in raw mode", 1, BINS_MAX, 0, 0, BEAM_MASK_ALL,
                                1'b1));
    cases.push_back(commit_case("no guard in first-photon mode", 1, BINS_MAX, 2, 255,
                                BEAM_MASK_ALL, 1'b1));
    cases.push_back(commit_case("largest N and smallest NUM_BINS", SHOTS_MAX, BINS_MIN, 0, 1,
                                BEAM_MASK_ALL, 1'b1));
    cases.push_back(commit_case("refused while a commit is pending", 0, BINS_MAX, 0, 1,
                                BEAM_MASK_ALL, 1'b0));

    pending = 1'b0;
    axil.check_read(REG_STATUS, '0, "STATUS before the first commit");
    foreach (cases[i]) begin
      write_settings(cases[i]);
      axil.write(REG_CTRL, CTRL_COMMIT, '1, cases[i].accepted ? RESP_OKAY : RESP_SLVERR,
                 {"COMMIT with ", cases[i].name});
      pending = pending || cases[i].accepted;
      axil.check_read(REG_STATUS,
                      (pending ? STATUS_COMMIT_PENDING : '0) |
                     (cases[i].accepted ? '0 : STATUS_COMMIT_ERR),
                      {"STATUS after COMMIT with ", cases[i].name});
      axil.check_read(REG_CTRL, '0, {"CTRL after COMMIT with ", cases[i].name});
      if (!cases[i].accepted) begin
        axil.write_ok(REG_STATUS, ~STATUS_COMMIT_ERR, "STATUS write of 0 to COMMIT_ERR");
        axil.check_read(REG_STATUS, STATUS_COMMIT_ERR, "COMMIT_ERR kept by a write of 0",
                        STATUS_COMMIT_ERR);
        axil.write_ok(REG_STATUS, STATUS_COMMIT_ERR, "STATUS W1C of COMMIT_ERR");
        axil.check_read(REG_STATUS, pending ? STATUS_COMMIT_PENDING : '0,
                        "STATUS after COMMIT_ERR cleared");
      end
    end
    axil.write_ok(REG_STATUS, '1, "STATUS write of all ones");
    axil.check_read(REG_STATUS, STATUS_COMMIT_PENDING, "COMMIT_PENDING kept by a write of all ones");

    // The last commit wins: beam 0 only, N = 2, smallest NUM_BINS, raw
    gate = 16'h0123;
    write_settings(commit_case("histogram", 2, BINS_MIN, 0, 1, DATA_W'(1), 1'b1));
    axil.write_ok(REG_GATE_START, DATA_W'(gate), "GATE_START[0]");
    axil.write_ok(REG_CTRL, CTRL_COMMIT, "COMMIT of the histogram settings");
    axil.check_read(REG_STATUS, STATUS_COMMIT_PENDING, "STATUS with the histogram settings staged");

    // Settings written while pending change the software copy only
    axil.write_ok(REG_SHOTS, 32'd3, "SHOTS rewritten while pending");
    axil.check_read(REG_SHOTS, 32'd3, "SHOTS software copy");

    // A shot start and an event while ENABLE is 0 are ignored
    bus_cycle(1'b1, 1'b0, beam_bit(0), codes_at(0, gate));
    bus_cycle(1'b0, 1'b0, beam_bit(0), codes_at(0, gate));
    bus_idle(4);
    axil.check_read(REG_SEQ_NEXT, '0, "SEQ_NEXT after a shot start while disabled");
    axil.check_read(REG_STATUS, STATUS_COMMIT_PENDING, "STATUS after a shot start while disabled");
    check_counter(REG_CNT_SHOTS, 0, "CNT_SHOTS after a shot start while disabled");
    check_counter(REG_CNT_FRAMING, 0, "CNT_FRAMING after a shot start while disabled");
    check_counter(REG_CNT_EVENTS_NO_SHOT, 0, "CNT_EVENTS_NO_SHOT after events while disabled");

    // Two shots with events on bins 0, 3 (twice, consecutive cycles) and the
    // last bin, one pre-gate event, one beyond the gate and one on a disabled beam
    axil.write_ok(REG_CTRL, CTRL_ENABLE, "ENABLE");
    tb_spad.u_beats.forget_beats();
    tod_first = tod_base + TOD_W'(tod_count);
    bus_cycle(1'b1, 1'b0, beam_bit(0), codes_at(0, gate));
    bus_cycle(1'b0, 1'b0, beam_bit(0) | beam_bit(1), codes_at(0, gate + 16'd3));
    bus_cycle(1'b0, 1'b0, beam_bit(0), codes_at(0, gate + 16'd3));
    bus_cycle(1'b0, 1'b0, beam_bit(0), codes_at(0, gate - 16'd1));
    bus_idle(2);
    axil.check_read(REG_STATUS, STATUS_SHOT_OPEN | STATUS_HIST_OPEN,
                    "STATUS in the first shot, commit taken");
    axil.check_read(REG_SEQ_NEXT, 32'd1, "SEQ_NEXT in the first shot");
    bus_cycle(1'b0, 1'b1, beam_bit(0), codes_at(0, gate + 16'(BINS_MIN - 1)));
    bus_idle(2);
    axil.check_read(REG_STATUS, STATUS_HIST_OPEN, "STATUS between the shots");
    bus_cycle(1'b1, 1'b0, '0, '0);
    bus_cycle(1'b0, 1'b0, beam_bit(0), codes_at(0, gate + 16'(BINS_MIN)));
    bus_cycle(1'b0, 1'b1, '0, '0);
    close_cycle = cycle;

    // Header within 64 cycles of the closing shot end, one packet in all
    extend_deadline(128);
    while (tb_spad.u_beats.header_after(close_cycle) < 0 && cycle < close_cycle + 128) begin
      next_cycle();
    end
    header_cycle = tb_spad.u_beats.header_after(close_cycle);
    if (header_cycle < 0 || header_cycle - close_cycle > 64) begin
      `TB_ERROR(("cycle %0d: header %0d cycles after the closing shot end (at most 64)",
                 cycle, header_cycle - close_cycle))
    end
    wait_packet_beats(beats_per_beam(BINS_MIN), 1000, "packet of beam 0");
    counts.delete();
    counts[0] = 1;
    counts[3] = 2;
    counts[BINS_MIN-1] = 1;
    check_raw_packet(0, expected_header(0, BINS_MIN, 2, gate, 0, tod_first, 1),
                     expected_trailer(0, 0, 1), counts, "histogram of the pending commit");

    // Counters of section 7.2
    events = 4;
    axil.check_read(REG_STATUS, '0, "STATUS after the histogram");
    axil.check_read(REG_SEQ_NEXT, 32'd2, "SEQ_NEXT after two shots");
    check_counter(REG_CNT_SHOTS, 2, "CNT_SHOTS");
    check_counter(REG_CNT_DROPPED_SHOTS, 0, "CNT_DROPPED_SHOTS");
    check_counter(REG_CNT_FRAMING, 0, "CNT_FRAMING");
    check_counter(REG_CNT_EVENTS_IN, longint'(events), "CNT_EVENTS_IN");
    check_counter(REG_CNT_EVENTS_OUT, 2, "CNT_EVENTS_OUT (pre-gate and beyond the last bin)");
    check_counter(REG_CNT_EVENTS_NO_SHOT, 0, "CNT_EVENTS_NO_SHOT");
    check_counter(REG_CNT_EVENTS_DROPPED, 0, "CNT_EVENTS_DROPPED");
    check_counter(REG_CNT_HISTOGRAMS, 1, "CNT_HISTOGRAMS");

    // Framing errors: an end with no shot open, then a stray event
    bus_cycle(1'b0, 1'b1, '0, '0);
    bus_cycle(1'b0, 1'b0, beam_bit(0), codes_at(0, gate));
    bus_idle(4);
    check_counter(REG_CNT_FRAMING, 2, "CNT_FRAMING after a stray end and a stray event");
    check_counter(REG_CNT_EVENTS_NO_SHOT, 1, "CNT_EVENTS_NO_SHOT after a stray event");

    // Clear of the counters
    axil.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_CLEAR_COUNTERS, "CLEAR_COUNTERS");
    axil.check_read(REG_CTRL, CTRL_ENABLE, "CTRL after CLEAR_COUNTERS");
    check_counter(REG_CNT_SHOTS, 0, "CNT_SHOTS cleared");
    check_counter(REG_CNT_FRAMING, 0, "CNT_FRAMING cleared");
    check_counter(REG_CNT_EVENTS_IN, 0, "CNT_EVENTS_IN cleared");
    check_counter(REG_CNT_EVENTS_OUT, 0, "CNT_EVENTS_OUT cleared");
    check_counter(REG_CNT_EVENTS_NO_SHOT, 0, "CNT_EVENTS_NO_SHOT cleared");
    check_counter(REG_CNT_HISTOGRAMS, 0, "CNT_HISTOGRAMS cleared");
    axil.check_read(REG_SEQ_NEXT, 32'd2, "SEQ_NEXT is no counter");
    axil.write_ok(REG_CTRL, '0, "ENABLE off");
  endtask
