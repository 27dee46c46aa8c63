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
      `TB_SPAD_ERROR(("cycle %0d: %s: %0d of %0d beats", cycle, what, beats_seen(), count))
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
        `TB_SPAD_ERROR(("%s, beam %0d: header %s, expected SEQ %0d DROPPED %0d", what, b,
                        header_text(HIST_DATA_W'(header)), seq, dropped))
      end
      if (trailer.kind != KIND_TRAILER || trailer.flags[FLAG_DROPS] != (dropped != 0) ||
          trailer.seq_first != seq) begin
        `TB_SPAD_ERROR(("%s, beam %0d: trailer %s, expected SEQ %0d and DROPS %0b", what, b,
                        trailer_text(HIST_DATA_W'(trailer)), seq, dropped != 0))
      end
    end
  endtask

  task automatic test_drops_saturate();
    int packet_beats;

    packet_beats = BEAMS * beats_per_beam(BINS_MAX);
    reset_block(4, "reset");
    wait_clear_end("bank clear");
    write_ok(REG_CTRL, CTRL_ENABLE, "ENABLE");
    tb_spad.u_beats.forget_beats();
    ready_percent = 0;

    // A closes and is handed over, B opens in the free bank and closes
    bus_cycle(1'b1, 1'b0, beam_bit(0), codes_at(0, 16'd1));
    bus_cycle(1'b0, 1'b1, '0, '0);
    bus_idle(16);
    bus_cycle(1'b1, 1'b0, beam_bit(0), codes_at(0, 16'd2));
    bus_cycle(1'b0, 1'b1, '0, '0);
    bus_idle(16);
    check_read(REG_STATUS, STATUS_HIST_WAITING | STATUS_READOUT_BUSY,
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
    check_read(REG_SEQ_NEXT, DATA_W'(2 + DROP_SHOTS), "SEQ_NEXT after the dropped shots");
    if (beats_seen() != 0) begin
      `TB_SPAD_ERROR(("cycle %0d: %0d beats taken while m_hist_tready was low", cycle,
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
