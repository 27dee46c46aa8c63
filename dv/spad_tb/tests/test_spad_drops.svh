// ============================================================================
// test_spad_drops.svh : dropped shots, sequence numbers and DROPPED saturation
// ============================================================================

  // --------------------------------------------------------------------------
  // drops_saturate
  // --------------------------------------------------------------------------
  // Histogram A is read out behind ready 0, histogram B waits for it, and
  // every later shot is dropped until DROPPED has passed 65,535. Histogram C
  // then reports the saturated count (sections 4.1, 4.5, 6.2 and 6.3).
  localparam int DROP_SHOTS   = 65_540;
  localparam int DROP_EVENTS  = 5;

  task automatic drop_wait_beats(input int count, input string what);
    longint start;
    start = cycle;
    extend_deadline(longint'(count) * 4 + 4096);
    while (beats_seen() < count && cycle - start < longint'(count) * 4 + 4096) next_cycle();
    if (beats_seen() < count) begin
      `TB_ERROR(("cycle %0d: %s: %0d of %0d beats", cycle, what, beats_seen(), count))
    end
  endtask

  task automatic check_drop_header(input int first, input logic [SEQ_W-1:0] seq,
                                   input logic [DROP_W-1:0] dropped, input string what);
    spad_header_beat_t  header;
    spad_trailer_beat_t trailer;
    int                 packet;
    packet = beats_per_beam(BINS_MAX);
    for (int b = 0; b < BEAMS; b++) begin
      header  = spad_header_beat_t'(tb_spad.u_beats.beats[first + b * packet].data);
      trailer = spad_trailer_beat_t'(tb_spad.u_beats.beats[first + (b + 1) * packet - 1].data);
      if (header.kind != KIND_HEADER || int'(header.beam) != b || header.seq_first != seq ||
          header.dropped != dropped) begin
        `TB_ERROR(("%s, beam %0d: header %s, expected SEQ %0d DROPPED %0d", what, b,
                   header_text(HIST_DATA_W'(header)), seq, dropped))
      end
      if (trailer.kind != KIND_TRAILER || trailer.flags[FLAG_DROPS] != (dropped != 0) ||
          trailer.seq_first != seq) begin
        `TB_ERROR(("%s, beam %0d: trailer %s, expected SEQ %0d and DROPS %0b", what, b,
                   trailer_text(HIST_DATA_W'(trailer)), seq, dropped != 0))
      end
    end
  endtask

  task automatic test_drops_saturate();
    int packet_beats;

    packet_beats = BEAMS * beats_per_beam(BINS_MAX);
    reset_block(4, "reset");
    wait_clear_end("bank clear");
    axil.write_ok(REG_CTRL, CTRL_ENABLE, "ENABLE");
    tb_spad.u_beats.forget_beats();
    ready_percent = 0;

    // A closes and is handed over, B opens in the free bank and closes
    bus_cycle(1'b1, 1'b0, beam_bit(0), codes_at(0, 16'd1));
    bus_cycle(1'b0, 1'b1, '0, '0);
    bus_idle(16);
    bus_cycle(1'b1, 1'b0, beam_bit(0), codes_at(0, 16'd2));
    bus_cycle(1'b0, 1'b1, '0, '0);
    bus_idle(16);
    axil.check_read(REG_STATUS, STATUS_HIST_WAITING | STATUS_READOUT_BUSY,
                    "STATUS with A under readout and B waiting",
                    STATUS_HIST_WAITING | STATUS_READOUT_BUSY | STATUS_HIST_OPEN);

    // Dropped shots, one cycle each; the first few carry an event
    for (int shot = 0; shot < DROP_SHOTS; shot++) begin
      bus_cycle(1'b1, shot > 0, (shot < DROP_EVENTS) ? beam_bit(0) : '0, codes_at(0, 16'd3));
    end
    bus_cycle(1'b0, 1'b1, '0, '0);
    bus_idle(4);
    check_counter(REG_CNT_SHOTS, 2, "CNT_SHOTS with every later shot dropped");
    check_counter(REG_CNT_DROPPED_SHOTS, longint'(DROP_SHOTS), "CNT_DROPPED_SHOTS");
    check_counter(REG_CNT_EVENTS_DROPPED, longint'(DROP_EVENTS), "CNT_EVENTS_DROPPED");
    check_counter(REG_CNT_EVENTS_IN, 2, "CNT_EVENTS_IN of A and B");
    axil.check_read(REG_SEQ_NEXT, DATA_W'(2 + DROP_SHOTS), "SEQ_NEXT after the dropped shots");
    if (beats_seen() != 0) begin
      `TB_ERROR(("cycle %0d: %0d beats taken while m_hist_tready was low", cycle,
                 beats_seen()))
    end

    // Release the stream, then C takes the saturated count
    ready_percent = 100;
    drop_wait_beats(2 * packet_beats, "histograms A and B");
    bus_cycle(1'b1, 1'b0, beam_bit(0), codes_at(0, 16'd4));
    bus_cycle(1'b0, 1'b1, '0, '0);
    wait_packet_beats(3 * packet_beats, 20_000, "histograms A, B and C");
    if (beats_seen() == 3 * packet_beats) begin
      check_drop_header(0, 0, '0, "histogram A");
      check_drop_header(packet_beats, 1, '0, "histogram B");
      check_drop_header(2 * packet_beats, SEQ_W'(2 + DROP_SHOTS), '1, "histogram C");
    end
    check_counter(REG_CNT_SHOTS, 3, "CNT_SHOTS after C");
    check_counter(REG_CNT_HISTOGRAMS, longint'(3 * BEAMS), "CNT_HISTOGRAMS after C");
  endtask

  // --------------------------------------------------------------------------
  // requests_meet
  // --------------------------------------------------------------------------
  // A register write is in use from its response cycle on (section 7.1), so
  // a shot start in the cycle of the write's handshake still sees the old
  // values, and one in the response cycle sees the new ENABLE (section 7.4).
  task automatic write_beside_shot(input logic [DATA_W-1:0] ctrl, input bit in_response_cycle,
                                   input string what);
    fork
      axil.write(REG_CTRL, ctrl, '1, RESP_OKAY, what);
      begin
        if (in_response_cycle) bus_idle(1);
        bus_cycle(1'b1, 1'b0, beam_bit(0), codes_at(0, 16'd2));
        if (axil.bvalid !== in_response_cycle) begin
          `TB_ERROR(("cycle %0d: %s: shot start not placed as intended (bvalid %0b)", cycle,
                     what, axil.bvalid))
        end
        bus_cycle(1'b0, 1'b1, '0, '0);
      end
    join
    bus_idle(4);
  endtask

  // ENABLE written to 0 so that it is in use in the cycle of a shot end
  task automatic disable_at_shot_end(input string what);
    fork
      axil.write(REG_CTRL, '0, '1, RESP_OKAY, what);
      begin
        bus_idle(1);
        bus_cycle(1'b0, 1'b1, '0, '0);
        if (axil.bvalid !== 1'b1) begin
          `TB_ERROR(("cycle %0d: %s: shot end not in the response cycle", cycle, what))
        end
      end
    join
    bus_idle(4);
  endtask

  function automatic bit packet_is(int first, int shots, bit short_hist, logic [SEQ_W-1:0] seq);
    spad_header_beat_t  header;
    spad_trailer_beat_t trailer;
    int                 last;
    header  = spad_header_beat_t'(tb_spad.u_beats.beats[first].data);
    last    = first + int'(header.num_bins) / BEAT_BINS + 1;
    trailer = spad_trailer_beat_t'(tb_spad.u_beats.beats[last].data);
    return header.shots == 11'(shots) && header.seq_first == seq &&
           trailer.kind == KIND_TRAILER && trailer.flags[FLAG_SHORT] == short_hist;
  endfunction

  function automatic logic [10:0] header_bins(int first);
    spad_header_beat_t header;
    header = spad_header_beat_t'(tb_spad.u_beats.beats[first].data);
    return header.num_bins;
  endfunction

  function automatic logic [SEQ_W-1:0] header_seq(int first);
    spad_header_beat_t header;
    header = spad_header_beat_t'(tb_spad.u_beats.beats[first].data);
    return header.seq_first;
  endfunction

  task automatic test_requests_meet();
    int first_bins;
    int second_bins;
    int first_beats;
    int second_beats;

    first_bins   = BINS_MIN;
    second_bins  = BINS_MIN + 8;
    first_beats  = beats_per_beam(first_bins);
    second_beats = beats_per_beam(second_bins);
    reset_block(4, "reset");
    wait_clear_end("bank clear");
    tb_spad.u_beats.forget_beats();

    // Staged copy X: beam 0, smallest NUM_BINS; software copy Y: 8 bins more
    axil.write_ok(REG_BEAM_MASK, 32'h1, "BEAM_MASK beam 0");
    axil.write_ok(REG_NUM_BINS, DATA_W'(first_bins), "NUM_BINS of X");
    axil.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, "COMMIT of X");
    axil.write_ok(REG_NUM_BINS, DATA_W'(second_bins), "NUM_BINS of Y");

    // COMMIT of Y taken in the cycle of the shot start that opens a histogram
    write_beside_shot(CTRL_ENABLE | CTRL_COMMIT, 1'b0, "COMMIT beside the opening shot start");
    axil.check_read(REG_STATUS, STATUS_COMMIT_PENDING, "Y still pending after the shot",
                    STATUS_COMMIT_PENDING);
    wait_packet_beats(first_beats, 2000, "histogram of X");

    // The next histogram takes Y
    bus_cycle(1'b1, 1'b0, '0, '0);
    bus_cycle(1'b0, 1'b1, '0, '0);
    wait_packet_beats(first_beats + second_beats, 2000, "histogram of Y");
    axil.check_read(REG_STATUS, '0, "nothing pending after the histogram of Y", STATUS_COMMIT_PENDING);

    // ENABLE written to 0: a shot start in its response cycle is ignored,
    // one in the cycle before is taken
    write_beside_shot('0, 1'b1, "ENABLE 0 beside a shot start");
    axil.check_read(REG_SEQ_NEXT, 32'd2, "SEQ_NEXT after a shot start beside ENABLE 0");
    axil.write_ok(REG_CTRL, CTRL_ENABLE, "ENABLE again");
    write_beside_shot('0, 1'b0, "ENABLE 0 a cycle after a shot start");
    axil.check_read(REG_SEQ_NEXT, 32'd3, "SEQ_NEXT after a shot start before ENABLE 0");
    wait_packet_beats(first_beats + 2 * second_beats, 2000, "histogram of the last shot");

    // N = 2: ENABLE 0 at the N-th shot end gives a full histogram, at the
    // first shot end a short one (section 4.3)
    axil.write_ok(REG_SHOTS, 32'd2, "SHOTS 2");
    axil.write_ok(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, "COMMIT of N = 2");
    bus_cycle(1'b1, 1'b0, beam_bit(0), codes_at(0, 16'd5));
    bus_cycle(1'b0, 1'b1, '0, '0);
    bus_cycle(1'b1, 1'b0, '0, '0);
    disable_at_shot_end("ENABLE 0 at the second shot end");
    axil.write_ok(REG_CTRL, CTRL_ENABLE, "ENABLE for the short histogram");
    bus_cycle(1'b1, 1'b0, '0, '0);
    disable_at_shot_end("ENABLE 0 at the first shot end");
    wait_packet_beats(first_beats + 4 * second_beats, 2000, "full and short histograms");
    if (beats_seen() == first_beats + 4 * second_beats) begin
      if (!packet_is(first_beats + 2 * second_beats, 2, 1'b0, 3)) begin
        `TB_ERROR(("histogram closed at its second shot end with ENABLE 0: %s, expected SHOTS 2 SEQ 3 and SHORT clear",
                   header_text(tb_spad.u_beats.beats[first_beats + 2 * second_beats].data)))
      end
      if (!packet_is(first_beats + 3 * second_beats, 1, 1'b1, 5)) begin
        `TB_ERROR(("histogram closed at its first shot end with ENABLE 0: %s, expected SHOTS 1 SEQ 5 and SHORT set",
                   header_text(tb_spad.u_beats.beats[first_beats + 3 * second_beats].data)))
      end
    end

    if (beats_seen() >= first_beats + 2 * second_beats) begin
      if (header_bins(0) != 11'(first_bins) || header_seq(0) != 0) begin
        `TB_ERROR(("first histogram: %s, expected NUM_BINS %0d SEQ 0",
                   header_text(tb_spad.u_beats.beats[0].data), first_bins))
      end
      if (header_bins(first_beats) != 11'(second_bins) || header_seq(first_beats) != 1) begin
        `TB_ERROR(("second histogram: %s, expected NUM_BINS %0d SEQ 1",
                   header_text(tb_spad.u_beats.beats[first_beats].data), second_bins))
      end
      if (header_bins(first_beats + second_beats) != 11'(second_bins) ||
          header_seq(first_beats + second_beats) != 2) begin
        `TB_ERROR(("third histogram: %s, expected NUM_BINS %0d SEQ 2",
                   header_text(tb_spad.u_beats.beats[first_beats + second_beats].data),
                   second_bins))
      end
    end
  endtask
