// ============================================================================
// test_axil_protocol.svh : register port handshakes, map, strobes, tables and commit
// ============================================================================

task automatic test_axil_protocol();
  register_t         settings     [$];
  logic [ADDR_W-1:0] unmapped     [$];
  logic [ADDR_W-1:0] gain_words   [3];
  logic [DATA_W-1:0] gain_first   [3];
  logic [DATA_W-1:0] gain_second  [3];
  logic [DATA_W-1:0] data;
  logic [DATA_W-1:0] counter_reads[COUNTER_COUNT];
  longint            since;

  setting_registers(settings);
  unmapped_registers(unmapped);

  // --------------------------------------------------------------------------
  // Identity and defaults after reset
  // --------------------------------------------------------------------------
  axil.check_read(REG_ID, ID_VALUE, "ID");
  axil.check_read(REG_BUILD, BUILD_VALUE, "BUILD");
  axil.check_read(REG_CTRL, '0, "CTRL after reset");
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0), "after reset");
  axil.check_read(REG_SEQ_NEXT, '0, "SEQ_NEXT after reset");
  foreach (settings[i]) begin
    axil.check_read(settings[i].addr, settings[i].reset_value, {settings[i].name, " after reset"});
  end
  for (int i = 0; i < COUNTER_COUNT; i++) begin
    axil.check_read(REG_COUNTERS + 13'(4 * i), '0, $sformatf("counter %0d after reset", i));
  end

  // Address bits 1:0 are ignored
  axil.check_read(REG_ID | 13'h3, ID_VALUE, "ID at offset 0x003");
  axil.check_read(REG_GATE_DELAY | 13'h1, 32'd256, "GATE_DELAY at offset 0x115");

  // --------------------------------------------------------------------------
  // Unmapped and read-only addresses
  // --------------------------------------------------------------------------
  foreach (unmapped[i]) begin
    axil.check_read(unmapped[i], '0, "unmapped read", '1, RESP_SLVERR);
    axil.write(unmapped[i], 32'hFFFF_FFFF, '1, RESP_SLVERR);
    axil.check_read(unmapped[i], '0, "unmapped read after a write", '1, RESP_SLVERR);
  end
  axil.write(REG_ID, 32'h0, '1, RESP_SLVERR);
  axil.write(REG_BUILD, 32'h0, '1, RESP_SLVERR);
  axil.write(REG_SEQ_NEXT, 32'h55, '1, RESP_SLVERR);
  for (int i = 0; i < COUNTER_COUNT; i++) begin
    axil.write(REG_COUNTERS + 13'(4 * i), 32'h1234_5678, '1, RESP_SLVERR);
  end
  axil.check_read(REG_ID, ID_VALUE, "ID after a write");
  axil.check_read(REG_BUILD, BUILD_VALUE, "BUILD after a write");
  axil.check_read(REG_SEQ_NEXT, '0, "SEQ_NEXT after a write");
  for (int i = 0; i < COUNTER_COUNT; i++) begin
    axil.check_read(REG_COUNTERS + 13'(4 * i), '0, $sformatf("counter %0d after a write", i));
  end

  // --------------------------------------------------------------------------
  // Handshake orders and held responses
  // --------------------------------------------------------------------------
  axil.write(REG_GATE_DELAY, 32'h1234, '1, RESP_OKAY, "", 0, 3);
  axil.check_read(REG_GATE_DELAY, 32'h1234, "address before data");
  axil.write(REG_GATE_DELAY, 32'h2345, '1, RESP_OKAY, "", 4, 0);
  axil.check_read(REG_GATE_DELAY, 32'h2345, "data before address");
  axil.write(REG_GATE_DELAY, 32'h3456, '1, RESP_OKAY, "", 2, 2);
  axil.check_read(REG_GATE_DELAY, 32'h3456, "address and data after a gap");
  axil.write(REG_GATE_DELAY, 32'h4567, '1, RESP_OKAY, "", 0, 0, 5);
  axil.read(REG_GATE_DELAY, data, RESP_OKAY, "", 4);
  if (data !== 32'h4567) begin
    `TB_ERROR(("cycle %0d: read with a held response gave 0x%0h, expected 0x4567", cycle, data))
  end

  // --------------------------------------------------------------------------
  // Back-to-back accesses
  // --------------------------------------------------------------------------
  // Each access starts in the cycle after the previous response, when the
  // readies must be high again
  for (int t = 0; t < 8; t++) begin
    axil.write(REG_COEF_GREEN + 13'(4 * t), 32'(12'h100 + t), '1, RESP_OKAY);
  end
  for (int t = 0; t < 8; t++) begin
    axil.check_read(REG_COEF_GREEN + 13'(4 * t), 32'(12'h100 + t), "back-to-back read");
  end

  // Writes and reads in flight together
  fork
    for (int t = 0; t < 8; t++) begin
      axil.write(REG_COEF_NIR + 13'(4 * t), 32'(12'hF00 + t), '1, RESP_OKAY);
    end
    for (int t = 0; t < 8; t++) begin
      axil.check_read(REG_COEF_GREEN + 13'(4 * t), 32'(12'h100 + t), "read beside writes");
    end
  join
  for (int t = 0; t < 8; t++) begin
    axil.check_read(REG_COEF_NIR + 13'(4 * t), 32'(12'hF00 + t), "write beside reads");
  end

  // A read and a write of one register in the same cycle read the old value
  fork
    axil.write(REG_SURF_WINDOW, 32'h15, '1, RESP_OKAY);
    axil.read(REG_SURF_WINDOW, data);
  join
  if (data !== 32'd8) begin
    `TB_ERROR(("cycle %0d: read beside a write of SURF_WINDOW gave 0x%0h, expected the old 0x8",
               cycle, data))
  end
  axil.check_read(REG_SURF_WINDOW, 32'h15, "SURF_WINDOW after the same-cycle write");

  // --------------------------------------------------------------------------
  // Byte strobes
  // --------------------------------------------------------------------------
  axil.write(REG_SURF_FACTOR, 32'hA1B2_C3D4, 4'b0001, RESP_OKAY);
  axil.check_read(REG_SURF_FACTOR, 32'h0400_04D4, "SURF_FACTOR strobe 0001");
  axil.write(REG_SURF_FACTOR, 32'hA1B2_C3D4, 4'b0010, RESP_OKAY);
  axil.check_read(REG_SURF_FACTOR, 32'h0400_C3D4, "SURF_FACTOR strobe 0010");
  axil.write(REG_SURF_FACTOR, 32'hA1B2_C3D4, 4'b0100, RESP_OKAY);
  axil.check_read(REG_SURF_FACTOR, 32'h04B2_C3D4, "SURF_FACTOR strobe 0100");
  axil.write(REG_SURF_FACTOR, 32'hA1B2_C3D4, 4'b1000, RESP_OKAY);
  axil.check_read(REG_SURF_FACTOR, 32'hA1B2_C3D4, "SURF_FACTOR strobe 1000");
  axil.write(REG_SURF_FACTOR, 32'h1122_3344, 4'b0101, RESP_OKAY);
  axil.check_read(REG_SURF_FACTOR, 32'hA122_C344, "SURF_FACTOR strobe 0101");
  axil.write(REG_SURF_FACTOR, 32'h0, 4'b0000, RESP_OKAY);
  axil.check_read(REG_SURF_FACTOR, 32'hA122_C344, "SURF_FACTOR strobe 0000");
  axil.write(REG_T0_WINDOW, 32'hFFFF_FFFF, 4'b1000, RESP_OKAY);
  axil.check_read(REG_T0_WINDOW, 32'h0340_0000, "T0_WINDOW strobe 1000");

  // --------------------------------------------------------------------------
  // Field widths: unused bits read as 0 and ignore writes
  // --------------------------------------------------------------------------
  foreach (settings[i]) begin
    axil.write(settings[i].addr, 32'hFFFF_FFFF, '1, RESP_OKAY);
    axil.check_read(settings[i].addr, settings[i].mask, {settings[i].name, " after writing ones"});
    axil.write(settings[i].addr, 32'h0, '1, RESP_OKAY);
    axil.check_read(settings[i].addr, 32'h0, {settings[i].name, " after writing zero"});
  end
  axil.write(REG_GATE_DELAY, 32'h0300, '1, RESP_OKAY);

  // --------------------------------------------------------------------------
  // Table windows
  // --------------------------------------------------------------------------
  gain_words  = '{REG_GAIN_TABLE, REG_GAIN_TABLE + 13'h4, REG_GAIN_TABLE + 13'h7FC};
  gain_first  = '{32'h1000_0FFF, 32'h2345_1234, 32'hFFFF_0001};
  gain_second = '{32'h0800_0400, 32'h5A5A_A5A5, 32'h0001_FFFF};

  axil.write(gain_words[0], 32'h1111_1111, 4'b0011, RESP_SLVERR, "", 0, 0, 0, TABLE_RESPONSE_LIMIT);
  axil.write(gain_words[0], 32'h1111_1111, 4'b1110, RESP_SLVERR, "", 0, 0, 0, TABLE_RESPONSE_LIMIT);
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0), "after partial table writes");

  // Partial decay-table writes are refused like gain-table ones
  axil.write(REG_DECAY_TABLE, 32'h1234_5678, 4'b0111, RESP_SLVERR, "", 0, 0, 0,
             TABLE_RESPONSE_LIMIT);
  axil.write(REG_DECAY_TABLE + 13'h7FC, 32'h1234_5678, 4'b1000, RESP_SLVERR, "", 0, 0, 0,
             TABLE_RESPONSE_LIMIT);
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0), "after partial decay-table writes");

  // Inactive bank 1 takes the first set
  foreach (gain_words[i]) axil.write(gain_words[i], gain_first[i], '1, RESP_OKAY, "", 0, 0, 0,
                                     TABLE_RESPONSE_LIMIT);
  foreach (gain_words[i]) begin
    axil.check_read(gain_words[i], gain_first[i], "gain word in bank 1", '1, RESP_OKAY,
                    TABLE_RESPONSE_LIMIT);
  end
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 0), "after gain-table writes");

  // Commit while disabled swaps the gain table within a few cycles
  since = cycle + 1;
  axil.write(REG_CTRL, CTRL_COMMIT, '1, RESP_OKAY);
  wait_commit_done(since, "first commit while disabled");
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1), "after the first commit");
  axil.check_read(REG_CTRL, '0, "CTRL after a commit");

  // Inactive bank 0 takes the second set
  foreach (gain_words[i]) axil.write(gain_words[i], gain_second[i], '1, RESP_OKAY, "", 0, 0, 0,
                                     TABLE_RESPONSE_LIMIT);
  foreach (gain_words[i]) begin
    axil.check_read(gain_words[i], gain_second[i], "gain word in bank 0", '1, RESP_OKAY,
                    TABLE_RESPONSE_LIMIT);
  end
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1), "after the second table load");

  // Swap back: the window shows bank 1 with the first set again
  since = cycle + 1;
  axil.write(REG_CTRL, CTRL_COMMIT, '1, RESP_OKAY);
  wait_commit_done(since, "second commit while disabled");
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 2), "after the second commit");
  foreach (gain_words[i]) begin
    axil.check_read(gain_words[i], gain_first[i], "bank 1 after the swap back", '1, RESP_OKAY,
                    TABLE_RESPONSE_LIMIT);
  end

  // A settings-only commit keeps the gain bank
  axil.write(REG_GATE_DELAY, 32'h0300, '1, RESP_OKAY);
  since = cycle + 1;
  axil.write(REG_CTRL, CTRL_COMMIT, '1, RESP_OKAY);
  wait_commit_done(since, "settings-only commit");
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 3), "after a settings-only commit");
  foreach (gain_words[i]) begin
    axil.check_read(gain_words[i], gain_first[i], "bank 1 after a settings-only commit", '1,
                    RESP_OKAY, TABLE_RESPONSE_LIMIT);
  end

  // --------------------------------------------------------------------------
  // Commit held busy: enabled with no trigger
  // --------------------------------------------------------------------------
  axil.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, '1, RESP_OKAY);
  wait_cycles(40);
  check_status(status_word(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 3), "while the commit waits for a trigger");
  axil.check_read(REG_CTRL, CTRL_ENABLE, "CTRL while the commit is busy");

  // Settings and tables are refused, CTRL is not
  axil.write(REG_GATE_DELAY, 32'h0400, '1, RESP_SLVERR);
  axil.check_read(REG_GATE_DELAY, 32'h0300, "GATE_DELAY after a refused write");
  axil.write(REG_WEIGHT, 32'h77, 4'b0001, RESP_SLVERR);
  axil.check_read(REG_WEIGHT, 32'h0, "WEIGHT[0] after a refused write");
  axil.write(gain_words[0], 32'hDEAD_BEEF, '1, RESP_SLVERR, "", 0, 0, 0, TABLE_RESPONSE_LIMIT);
  axil.check_read(gain_words[0], gain_first[0], "gain word after a refused write", '1, RESP_OKAY,
                  TABLE_RESPONSE_LIMIT);
  check_status(status_word(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 3), "after refused writes");
  axil.write(REG_CTRL, CTRL_ENABLE, '1, RESP_OKAY);
  check_status(status_word(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 3), "after a CTRL write while busy");

  // A second COMMIT while busy sets the sticky error, which W1C clears
  axil.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, '1, RESP_OKAY);
  check_status(status_word(1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 3), "after a COMMIT while busy");
  axil.write(REG_STATUS, 32'h0, '1, RESP_OKAY);
  check_status(status_word(1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 3), "after writing 0 to STATUS");
  axil.write(REG_STATUS, STATUS_COMMIT_ERR, '1, RESP_OKAY);
  check_status(status_word(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 3), "after clearing COMMIT_ERR");

  // Disabling with the commit pending completes it
  since = cycle + 1;
  axil.write(REG_CTRL, 32'h0, '1, RESP_OKAY);
  wait_commit_done(since, "commit completed by disabling");
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 4), "after disabling");
  axil.write(REG_GATE_DELAY, 32'h0500, '1, RESP_OKAY);
  axil.check_read(REG_GATE_DELAY, 32'h0500, "GATE_DELAY after the commit completed");

  // --------------------------------------------------------------------------
  // Counters and clear
  // --------------------------------------------------------------------------
  axil.write(REG_CTRL, CTRL_CLEAR, '1, RESP_OKAY);
  axil.check_read(REG_CTRL, '0, "CTRL after CLEAR_COUNTERS");
  for (int i = 0; i < COUNTER_COUNT; i++) begin
    axil.read(REG_COUNTERS + 13'(4 * i), counter_reads[i]);
    if (counter_reads[i] !== '0) begin
      `TB_ERROR(("cycle %0d: counter %0d is %0d with no trigger", cycle, i, counter_reads[i]))
    end
  end
  axil.check_read(REG_SEQ_NEXT, '0, "SEQ_NEXT with no trigger");
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 4), "after the counters");

  // --------------------------------------------------------------------------
  // Decay table
  // --------------------------------------------------------------------------
  // Writes go to the inactive bank 1 and set DECAY_PENDING (STATUS bit 7). A
  // commit while disabled swaps the decay bank (bit 6) and leaves the gain
  // table where it is.
  axil.write(REG_DECAY_TABLE, 32'hCAFE_0123, '1, RESP_OKAY, "", 0, 0, 0, TABLE_RESPONSE_LIMIT);
  axil.write(REG_DECAY_TABLE + 13'h7FC, 32'h8000_FFFF, '1, RESP_OKAY, "", 0, 0, 0,
             TABLE_RESPONSE_LIMIT);
  axil.check_read(REG_DECAY_TABLE, 32'hCAFE_0123, "decay word 0 in bank 1", '1, RESP_OKAY,
                  TABLE_RESPONSE_LIMIT);
  axil.check_read(REG_DECAY_TABLE + 13'h7FC, 32'h8000_FFFF, "decay word 511 in bank 1", '1,
                  RESP_OKAY, TABLE_RESPONSE_LIMIT);
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 4) | 32'h80, "after decay-table writes");
  since = cycle + 1;
  axil.write(REG_CTRL, CTRL_COMMIT, '1, RESP_OKAY);
  wait_commit_done(since, "decay-only commit while disabled");
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 5) | 32'h40, "after the decay-only commit");
endtask
