// ============================================================================
// test_spad_axil.svh : AXI4-Lite ordering of the register port
// ============================================================================

  // --------------------------------------------------------------------------
  // axil_order
  // --------------------------------------------------------------------------
  task automatic test_axil_order();
    logic [DATA_W-1:0] data;
    logic [ADDR_W-1:0] gate_last;

    gate_last = REG_GATE_START + ADDR_W'(4 * (BEAMS - 1));
    reset_block(4, "reset");

    // AW before W, W before AW, both together
    axil.write(REG_GATE_START, 32'h1111, '1, RESP_OKAY, "AW three cycles before W", 0, 3);
    axil.check_read(REG_GATE_START, 32'h1111, "GATE_START[0] after AW before W");
    axil.write(REG_GATE_START, 32'h2222, '1, RESP_OKAY, "W three cycles before AW", 3, 0);
    axil.check_read(REG_GATE_START, 32'h2222, "GATE_START[0] after W before AW");
    axil.write(REG_GATE_START, 32'h3333, '1, RESP_OKAY, "AW one cycle before W", 0, 1);
    axil.write(REG_GATE_START, 32'h4444, '1, RESP_OKAY, "W one cycle before AW", 1, 0);
    axil.check_read(REG_GATE_START, 32'h4444, "GATE_START[0] after W one cycle before AW");
    axil.write(gate_last, 32'h5555, '1, RESP_OKAY, "AW and W together");
    axil.check_read(gate_last, 32'h5555, "last GATE_START after AW and W together");

    // Responses held until taken
    axil.write(REG_GATE_START, 32'h6666, '1, RESP_OKAY, "B taken four cycles late", 0, 0, 4);
    axil.write(12'h0FC, 32'h6666, '1, RESP_SLVERR, "SLVERR taken three cycles late", 0, 0, 3);
    axil.read(REG_GATE_START, data, RESP_OKAY, "R taken four cycles late", 4);
    if (data !== 32'h6666) begin
      `TB_ERROR(("cycle %0d: late read gave 0x%08h, expected 0x6666", cycle, data))
    end
    axil.read(12'h0FC, data, RESP_SLVERR, "SLVERR read taken two cycles late", 2);

    // A read and a write of one register together: the read sees the old value
    fork
      axil.write(REG_GATE_START, 32'h7777, '1, RESP_OKAY, "write beside a read");
      axil.read(REG_GATE_START, data, RESP_OKAY, "read beside a write");
    join
    if (data !== 32'h6666) begin
      `TB_ERROR(("cycle %0d: read beside a write of the same register gave 0x%08h, expected the old 0x6666",
                 cycle, data))
    end
    axil.check_read(REG_GATE_START, 32'h7777, "GATE_START[0] after the write beside a read");

    // A read and a write of different registers, the write split
    fork
      axil.write(gate_last, 32'h8888, '1, RESP_OKAY, "split write beside a read", 2, 0);
      axil.read(REG_ID, data, RESP_OKAY, "read beside a split write");
    join
    if (data !== SPAD_ID) begin
      `TB_ERROR(("cycle %0d: ID beside a write gave 0x%08h", cycle, data))
    end
    axil.check_read(gate_last, 32'h8888, "last GATE_START after the split write");

    // Back to back, with a read waiting for its response across a write
    fork
      begin
        axil.write(REG_SHOTS, 32'd7, '1, RESP_OKAY, "first of two writes");
        axil.write(REG_DEAD_BINS, 32'd9, '1, RESP_OKAY, "second of two writes");
      end
      axil.read(REG_SHOTS, data, RESP_OKAY, "read with R held", 5);
    join
    axil.check_read(REG_SHOTS, 32'd7, "SHOTS after back-to-back writes");
    axil.check_read(REG_DEAD_BINS, 32'd9, "DEAD_BINS after back-to-back writes");
  endtask

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------
  task automatic run_test(input string name);
    deadline = DIRECTED_LIMIT;
    case (name)
      "regs_access": test_regs_access();
      "regs_commit": test_regs_commit();
      "reset_ports": test_reset_ports();
      "axil_order":  test_axil_order();
      "drops_saturate": test_drops_saturate();
      "requests_meet":  test_requests_meet();
      default:       `TB_ERROR(("unknown test '%s'", name))
    endcase
  endtask
