// ============================================================================
// test_reset_ports.svh : ports in reset, in the first cycle after it, and resets mid-transfer
// ============================================================================

task automatic test_reset_ports();
  logic [DATA_W-1:0] data;
  longint            start;

  // --------------------------------------------------------------------------
  // First cycle after the initial reset
  // --------------------------------------------------------------------------
  first_cycle_access(REG_GATE_DELAY, 32'd256, 32'h1111, "initial reset");

  // --------------------------------------------------------------------------
  // Reset between the address and the data of a write
  // --------------------------------------------------------------------------
  axil.drive.awaddr  = REG_GATE_DELAY;
  axil.drive.awvalid = 1'b1;
  next_cycle();
  if (axil.awready !== 1'b1) `TB_ERROR(("cycle %0d: write address not taken", cycle))
  axil.drive.awvalid = 1'b0;
  next_cycle();
  next_cycle();
  apply_reset(4, 1'b1);
  first_cycle_access(REG_GATE_DELAY, 32'd256, 32'h2222, "reset between address and data");

  // --------------------------------------------------------------------------
  // Reset between the data and the address of a write
  // --------------------------------------------------------------------------
  axil.drive.wdata  = 32'h9999;
  axil.drive.wstrb  = '1;
  axil.drive.wvalid = 1'b1;
  next_cycle();
  if (axil.wready !== 1'b1) `TB_ERROR(("cycle %0d: write data not taken", cycle))
  axil.drive.wvalid = 1'b0;
  next_cycle();
  apply_reset(2, 1'b0);
  first_cycle_access(REG_T0_NOMINAL, 32'd0, 32'h0042, "reset between data and address");
  axil.check_read(REG_GATE_DELAY, 32'd256, "GATE_DELAY default after the reset");

  // --------------------------------------------------------------------------
  // Reset with a write response held
  // --------------------------------------------------------------------------
  axil.drive.awaddr  = REG_SURF_WINDOW;
  axil.drive.awvalid = 1'b1;
  axil.drive.wdata   = 32'h21;
  axil.drive.wstrb   = '1;
  axil.drive.wvalid  = 1'b1;
  axil.drive.bready  = 1'b0;
  next_cycle();
  axil.drive.awvalid = 1'b0;
  axil.drive.wvalid  = 1'b0;
  next_cycle();
  if (axil.bvalid !== 1'b1) `TB_ERROR(("cycle %0d: no write response to hold", cycle))
  next_cycle();
  apply_reset(3, 1'b1);
  if (axil.bvalid !== 1'b0) `TB_ERROR(("cycle %0d: write response survived the reset", cycle))
  first_cycle_access(REG_SURF_WINDOW, 32'd8, 32'h0033, "reset with a write response held");

  // --------------------------------------------------------------------------
  // Reset with a read response held
  // --------------------------------------------------------------------------
  axil.drive.araddr  = REG_ID;
  axil.drive.arvalid = 1'b1;
  axil.drive.rready  = 1'b0;
  next_cycle();
  axil.drive.arvalid = 1'b0;
  next_cycle();
  if (axil.rvalid !== 1'b1) `TB_ERROR(("cycle %0d: no read response to hold", cycle))
  next_cycle();
  apply_reset(1, 1'b0);
  first_cycle_access(REG_SURF_WINDOW, 32'd8, 32'h0034, "reset with a read response held");

  // --------------------------------------------------------------------------
  // Reset during table accesses
  // --------------------------------------------------------------------------
  axil.drive.awaddr  = REG_GAIN_TABLE + 13'h10;
  axil.drive.awvalid = 1'b1;
  axil.drive.wdata   = 32'h1234_5678;
  axil.drive.wstrb   = '1;
  axil.drive.wvalid  = 1'b1;
  next_cycle();
  axil.drive.awvalid = 1'b0;
  axil.drive.wvalid  = 1'b0;
  apply_reset(2, 1'b1);
  first_cycle_access(REG_TRACK_STEP, 32'd64, 32'h0010, "reset during a table write");
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0), "after a reset during a table write");

  axil.write(REG_GAIN_TABLE + 13'h14, 32'h0F0F_F0F0, '1, RESP_OKAY, "", 0, 0, 0,
             TABLE_RESPONSE_LIMIT);
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 0), "after a table write");
  axil.drive.araddr  = REG_GAIN_TABLE + 13'h14;
  axil.drive.arvalid = 1'b1;
  next_cycle();
  axil.drive.arvalid = 1'b0;
  next_cycle();
  apply_reset(2, 1'b0);
  first_cycle_access(REG_TRACK_STEP, 32'd64, 32'h0011, "reset during a table read");
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0), "after a reset during a table read");

  // --------------------------------------------------------------------------
  // Reset with a commit pending
  // --------------------------------------------------------------------------
  axil.write(REG_GAIN_TABLE, 32'h0001_0002, '1, RESP_OKAY, "", 0, 0, 0, TABLE_RESPONSE_LIMIT);
  axil.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, '1, RESP_OKAY);
  axil.write(REG_CTRL, CTRL_ENABLE | CTRL_COMMIT, '1, RESP_OKAY);
  check_status(status_word(1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 0), "with a commit pending");
  apply_reset(5, 1'b1);
  first_cycle_access(REG_CTRL, 32'h0, CTRL_ENABLE, "reset with a commit pending");
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0), "after a reset with a commit pending");
  axil.write(REG_CTRL, 32'h0, '1, RESP_OKAY);
  check_status(status_word(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0), "disabled after the reset");

  // --------------------------------------------------------------------------
  // Sequence numbers start at 0 after every reset
  // --------------------------------------------------------------------------
  trigger(1'b0, 0);
  axil.write(REG_CTRL, CTRL_ENABLE, '1, RESP_OKAY);
  trigger(1'b1, 0);
  wait_cycles(6);
  trigger(1'b1, 1);
  axil.check_read(REG_SEQ_NEXT, 32'd2, "SEQ_NEXT after two triggers");
  axil.check_read(REG_COUNTERS, 32'd2, "CNT_TRIGGERS after two triggers");

  // Trigger edges during the reset are ignored
  apply_reset(8, 1'b1, 1'b1);
  first_cycle_access(REG_SHOTS, 32'd1, 32'd1, "reset with shots in flight");
  axil.check_read(REG_SEQ_NEXT, 32'd0, "SEQ_NEXT after the reset");
  axil.check_read(REG_COUNTERS, 32'd0, "CNT_TRIGGERS after the reset");
  axil.write(REG_CTRL, CTRL_ENABLE, '1, RESP_OKAY);
  trigger(1'b1, 0);
  axil.check_read(REG_SEQ_NEXT, 32'd1, "SEQ_NEXT after the first trigger");
  axil.write(REG_CTRL, 32'h0, '1, RESP_OKAY);
  trigger(1'b0, 0);

  // The reset drops the shot in flight, so no record may appear
  apply_reset(3, 1'b0);
  first_cycle_access(REG_GATE_DELAY, 32'd256, 32'h0100, "reset with one shot in flight");
  start = cycle;
  while (cycle < start + 8 * GATE_LENGTH / BEAT + 1000) begin
    next_cycle();
    if (m_rec_tvalid !== 1'b0) begin
      `TB_ERROR(("cycle %0d: a record appeared after the reset dropped every shot", cycle))
      break;
    end
  end
  axil.check_read(REG_COUNTERS + 13'h4, 32'd0, "CNT_RECORDS at the end");
endtask
