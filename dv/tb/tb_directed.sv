// ============================================================================
// tb_directed.sv : directed tests with expected values from the specification
// ============================================================================

`include "tb_macros.svh"

module tb_directed
  import tb_pkg::*;
(
  input  logic                  clk,
  input  longint                cycle,

  output logic                  active,
  output logic                  done,

  output logic                  rst_n,
  output adc_data_t             adc_data,
  output logic [CHANNELS-1:0]   adc_valid,
  output logic [CHANNELS-1:0]   adc_trigger,
  output t0_data_t              t0_data,
  output logic                  t0_valid,
  output logic [TOD_W-1:0]      tod_time,
  input  logic                  shot_seq_valid,
  input  logic [SEQ_W-1:0]      shot_seq_number,
  output logic                  s_nav_tvalid,
  input  logic                  s_nav_tready,
  output logic [NAV_W-1:0]      s_nav_tdata,
  input  logic                  m_rec_tvalid,
  output logic                  m_rec_tready,

  output logic [ADDR_W-1:0]     s_axil_awaddr,
  output logic                  s_axil_awvalid,
  input  logic                  s_axil_awready,
  output logic [DATA_W-1:0]     s_axil_wdata,
  output logic [STRB_W-1:0]     s_axil_wstrb,
  output logic                  s_axil_wvalid,
  input  logic                  s_axil_wready,
  input  logic [1:0]            s_axil_bresp,
  input  logic                  s_axil_bvalid,
  output logic                  s_axil_bready,
  output logic [ADDR_W-1:0]     s_axil_araddr,
  output logic                  s_axil_arvalid,
  input  logic                  s_axil_arready,
  input  logic [DATA_W-1:0]     s_axil_rdata,
  input  logic [1:0]            s_axil_rresp,
  input  logic                  s_axil_rvalid,
  output logic                  s_axil_rready
);

  localparam int RESPONSE_TIMEOUT = 256;

  string test_name;
  bit    trace;

  // --------------------------------------------------------------------------
  // Drives
  // --------------------------------------------------------------------------
  // Tasks set the inputs of the next cycle here, and one process applies them
  // one time unit after each rising edge. Nonblocking assignments from several
  // places in loops commit in a fixed order in Verilator, not in the order
  // they ran.
  typedef struct packed {
    logic [CHANNELS-1:0] adc_trigger;
    logic                s_nav_tvalid;
    logic [NAV_W-1:0]    s_nav_tdata;
    logic [ADDR_W-1:0]   s_axil_awaddr;
    logic                s_axil_awvalid;
    logic [DATA_W-1:0]   s_axil_wdata;
    logic [STRB_W-1:0]   s_axil_wstrb;
    logic                s_axil_wvalid;
    logic                s_axil_bready;
    logic [ADDR_W-1:0]   s_axil_araddr;
    logic                s_axil_arvalid;
    logic                s_axil_rready;
  } drive_t;

  drive_t drive;

  function automatic void apply_drive();
    adc_trigger    = drive.adc_trigger;
    s_nav_tvalid   = drive.s_nav_tvalid;
    s_nav_tdata    = drive.s_nav_tdata;
    s_axil_awaddr  = drive.s_axil_awaddr;
    s_axil_awvalid = drive.s_axil_awvalid;
    s_axil_wdata   = drive.s_axil_wdata;
    s_axil_wstrb   = drive.s_axil_wstrb;
    s_axil_wvalid  = drive.s_axil_wvalid;
    s_axil_bready  = drive.s_axil_bready;
    s_axil_araddr  = drive.s_axil_araddr;
    s_axil_arvalid = drive.s_axil_arvalid;
    s_axil_rready  = drive.s_axil_rready;
  endfunction

  // --------------------------------------------------------------------------
  // Cycles
  // --------------------------------------------------------------------------
  // Every task starts and ends just after a rising edge: `cycle` is the cycle
  // that has just been sampled, and nonblocking drives land in cycle + 1.
  task automatic next_cycle();
    @(posedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) next_cycle();
  endtask

  function automatic bit port_outputs_low();
    return s_axil_awready === 1'b0 && s_axil_wready === 1'b0 && s_axil_arready === 1'b0 &&
           s_axil_bvalid === 1'b0 && s_axil_rvalid === 1'b0 && s_nav_tready === 1'b0 &&
           m_rec_tvalid === 1'b0 && shot_seq_valid === 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------
  // Write with each half presented after its own delay. A register answers in
  // the cycle after the later handshake, a table window within
  // TABLE_RESPONSE_LIMIT cycles.
  task automatic axil_write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                            input logic [STRB_W-1:0] strb, input logic [1:0] resp,
                            input int aw_delay = 0, input int w_delay = 0,
                            input int b_delay = 0, input bit table_access = 1'b0,
                            input bit immediate = 1'b1);
    longint first;
    longint aw_at;
    longint w_at;
    longint b_first;
    longint later;
    bit     aw_done;
    bit     w_done;
    bit     b_done;

    first   = cycle + 1;
    aw_done = 1'b0;
    w_done  = 1'b0;
    b_done  = 1'b0;
    aw_at   = -1;
    w_at    = -1;
    b_first = -1;
    later   = -1;
    drive.s_axil_awaddr  = addr;
    drive.s_axil_wdata   = data;
    drive.s_axil_wstrb   = strb;
    drive.s_axil_awvalid = aw_delay == 0;
    drive.s_axil_wvalid  = w_delay == 0;
    drive.s_axil_bready  = b_delay == 0;
    while (!b_done) begin
      next_cycle();
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1'b1;
        aw_at   = cycle;
      end else if (s_axil_awvalid && immediate) begin
        `TB_ERROR(("cycle %0d: write address 0x%0h presented while s_axil_awready is low", cycle,
                   addr))
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1'b1;
        w_at   = cycle;
      end else if (s_axil_wvalid && immediate) begin
        `TB_ERROR(("cycle %0d: write data for 0x%0h presented while s_axil_wready is low", cycle,
                   addr))
      end
      if (aw_done && w_done && later < 0) later = cycle;
      if (s_axil_bvalid && b_first < 0) begin
        b_first = cycle;
        if (later < 0 || later == cycle) begin
          `TB_ERROR(("cycle %0d: write response for 0x%0h before both halves were taken", cycle,
                     addr))
        end
      end
      if (later >= 0 && b_first < 0 && !table_access && cycle == later + 1) begin
        `TB_ERROR(("cycle %0d: no write response for register 0x%0h in the cycle after its handshake",
                   cycle, addr))
      end
      if (later >= 0 && b_first < 0 && table_access && cycle > later + TABLE_RESPONSE_LIMIT) begin
        `TB_ERROR(("cycle %0d: no write response for table address 0x%0h within %0d cycles",
                   cycle, addr, TABLE_RESPONSE_LIMIT))
        break;
      end
      if (cycle > first + RESPONSE_TIMEOUT) begin
        `TB_ERROR(("cycle %0d: write to 0x%0h not finished after %0d cycles", cycle, addr,
                   RESPONSE_TIMEOUT))
        break;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        b_done = 1'b1;
        if (trace) begin
          $display("cycle %0d: write 0x%0h <- 0x%08h strobe %4b: aw %0d w %0d resp %0d", cycle,
                   addr, data, strb, aw_at, w_at, s_axil_bresp);
        end
        if (s_axil_bresp !== resp) begin
          `TB_ERROR(("cycle %0d: write 0x%08h (strobe %4b) to 0x%0h answered %0d, expected %0d",
                     cycle, data, strb, addr, s_axil_bresp, resp))
        end
      end
      drive.s_axil_awvalid = !aw_done && (cycle + 1 >= first + aw_delay);
      drive.s_axil_wvalid  = !w_done && (cycle + 1 >= first + w_delay);
      drive.s_axil_bready  = (b_first >= 0) ? (cycle + 1 >= b_first + b_delay) : (b_delay == 0);
    end
    drive.s_axil_awvalid = 1'b0;
    drive.s_axil_wvalid  = 1'b0;
    drive.s_axil_bready  = 1'b1;
  endtask

  task automatic axil_read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                           input logic [1:0] resp = RESP_OKAY, input int r_delay = 0,
                           input bit table_access = 1'b0, input bit immediate = 1'b1);
    longint first;
    longint ar_at;
    longint r_first;
    bit     r_done;

    first   = cycle + 1;
    ar_at   = -1;
    r_first = -1;
    r_done  = 1'b0;
    data    = '0;
    drive.s_axil_araddr  = addr;
    drive.s_axil_arvalid = 1'b1;
    drive.s_axil_rready  = r_delay == 0;
    while (!r_done) begin
      next_cycle();
      if (s_axil_arvalid && s_axil_arready) begin
        ar_at = cycle;
      end else if (s_axil_arvalid && immediate) begin
        `TB_ERROR(("cycle %0d: read address 0x%0h presented while s_axil_arready is low", cycle,
                   addr))
      end
      if (s_axil_rvalid && r_first < 0) begin
        r_first = cycle;
        if (ar_at < 0 || ar_at == cycle) begin
          `TB_ERROR(("cycle %0d: read response for 0x%0h before its address was taken", cycle,
                     addr))
        end
      end
      if (ar_at >= 0 && r_first < 0 && !table_access && cycle == ar_at + 1) begin
        `TB_ERROR(("cycle %0d: no read response for register 0x%0h in the cycle after its handshake",
                   cycle, addr))
      end
      if (ar_at >= 0 && r_first < 0 && table_access && cycle > ar_at + TABLE_RESPONSE_LIMIT) begin
        `TB_ERROR(("cycle %0d: no read response for table address 0x%0h within %0d cycles",
                   cycle, addr, TABLE_RESPONSE_LIMIT))
        break;
      end
      if (cycle > first + RESPONSE_TIMEOUT) begin
        `TB_ERROR(("cycle %0d: read of 0x%0h not finished after %0d cycles", cycle, addr,
                   RESPONSE_TIMEOUT))
        break;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        r_done = 1'b1;
        data   = s_axil_rdata;
        if (trace) begin
          $display("cycle %0d: read 0x%0h -> 0x%08h: ar %0d resp %0d", cycle, addr, data, ar_at,
                   s_axil_rresp);
        end
        if (s_axil_rresp !== resp) begin
          `TB_ERROR(("cycle %0d: read of 0x%0h answered %0d, expected %0d", cycle, addr,
                     s_axil_rresp, resp))
        end
      end
      drive.s_axil_arvalid = ar_at < 0;
      drive.s_axil_rready  = (r_first >= 0) ? (cycle + 1 >= r_first + r_delay) : (r_delay == 0);
    end
    drive.s_axil_arvalid = 1'b0;
    drive.s_axil_rready  = 1'b1;
  endtask

  // Read and compare under a mask
  task automatic check_read(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] expected,
                            input string what, input logic [DATA_W-1:0] mask = '1,
                            input logic [1:0] resp = RESP_OKAY, input bit table_access = 1'b0);
    logic [DATA_W-1:0] data;
    axil_read(addr, data, resp, 0, table_access);
    if ((data & mask) !== (expected & mask)) begin
      `TB_ERROR(("cycle %0d: %s: read 0x%0h gave 0x%08h, expected 0x%08h under mask 0x%08h",
                 cycle, what, addr, data, expected, mask))
    end
  endtask

  task automatic check_status(input logic [DATA_W-1:0] expected, input string what);
    check_read(REG_STATUS, expected, {"STATUS ", what});
  endtask

  // Polls STATUS until COMMIT_BUSY clears, at most IDLE_COMMIT_LIMIT cycles
  // after the cycle given
  task automatic wait_commit_done(input longint since, input string what);
    logic [DATA_W-1:0] data;
    do begin
      axil_read(REG_STATUS, data);
    end while (data[0] && cycle <= since + IDLE_COMMIT_LIMIT);
    if (data[0]) begin
      `TB_ERROR(("cycle %0d: %s: COMMIT_BUSY still set %0d cycles after the commit", cycle, what,
                 cycle - since))
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // Asserts rst_n, either at the next edge or asynchronously in the middle of
  // the next cycle, holds it low in `low_cycles` cycles and returns at the
  // edge before the first working cycle. Every ready and valid must be low
  // from the assertion on.
  task automatic apply_reset(input int low_cycles, input bit mid_cycle,
                             input bit toggle_triggers = 1'b0);
    longint release_cycle;
    release_cycle = cycle + 1 + low_cycles;
    drive.s_axil_awvalid = 1'b0;
    drive.s_axil_wvalid  = 1'b0;
    drive.s_axil_arvalid = 1'b0;
    drive.s_nav_tvalid   = 1'b0;
    drive.s_axil_bready  = 1'b1;
    drive.s_axil_rready  = 1'b1;
    if (mid_cycle) begin
      #2;
      apply_drive();
      rst_n = 1'b0;
    end else begin
      rst_n <= 1'b0;
    end
    while (cycle < release_cycle + 1) begin
      next_cycle();
      if (!port_outputs_low()) begin
        `TB_ERROR(("cycle %0d: a ready or valid is high in reset", cycle))
      end
      if (cycle + 1 == release_cycle) rst_n <= 1'b1;
      // Trigger edges during the reset must be ignored
      drive.adc_trigger = (toggle_triggers && cycle + 1 < release_cycle && cycle[0]) ? '1 : '0;
    end
  endtask

  // Every ready is high in the first working cycle after a reset, and a write
  // and a read are taken in it. The read returns the value before the write.
  task automatic first_cycle_access(input logic [ADDR_W-1:0] addr,
                                    input logic [DATA_W-1:0] old_value,
                                    input logic [DATA_W-1:0] new_value, input string what);
    logic [DATA_W-1:0] data;
    drive.s_nav_tvalid = 1'b1;
    drive.s_nav_tdata  = {32'h0, 16'h1234, 16'h0000};
    fork
      axil_write(addr, new_value, '1, RESP_OKAY);
      axil_read(addr, data);
      begin
        next_cycle();
        if (s_nav_tready !== 1'b1) begin
          `TB_ERROR(("cycle %0d: %s: s_nav_tready low in the first cycle after the reset", cycle,
                     what))
        end
        drive.s_nav_tvalid = 1'b0;
      end
    join
    if (data !== old_value) begin
      `TB_ERROR(("cycle %0d: %s: read in the first cycle gave 0x%08h, expected 0x%08h", cycle,
                 what, data, old_value))
    end
    check_read(addr, new_value, {what, ", after the first-cycle write"});
  endtask

  // --------------------------------------------------------------------------
  // Triggers
  // --------------------------------------------------------------------------
  // Rising edge on every channel in the next cycle. shot_seq_valid must
  // follow in the cycle after the edge exactly when the trigger is counted.
  task automatic trigger(input bit counted, input longint number);
    longint edge_cycle;
    drive.adc_trigger = '1;
    edge_cycle = cycle + 1;
    next_cycle();
    next_cycle();
    drive.adc_trigger = '0;
    if (shot_seq_valid !== counted) begin
      `TB_ERROR(("cycle %0d: shot_seq_valid is %0b after the trigger of cycle %0d, expected %0b",
                 cycle, shot_seq_valid, edge_cycle, counted))
    end else if (counted && shot_seq_number !== SEQ_W'(number)) begin
      `TB_ERROR(("cycle %0d: shot_seq_number %0d, expected %0d", cycle, shot_seq_number, number))
    end
    next_cycle();
    if (shot_seq_valid !== 1'b0) begin
      `TB_ERROR(("cycle %0d: shot_seq_valid longer than one cycle", cycle))
    end
    next_cycle();
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
`include "tests/test_axil_protocol.svh"
`include "tests/test_reset_ports.svh"

  initial begin
    active               = $value$plusargs("test=%s", test_name);
    trace                = $test$plusargs("axil_trace");
    done                 = 1'b0;
    rst_n                = 1'b1;
    adc_data             = '0;
    adc_valid            = '1;
    t0_data              = '0;
    t0_valid             = 1'b1;
    m_rec_tready         = 1'b1;
    drive                = '0;
    drive.s_axil_bready  = 1'b1;
    drive.s_axil_rready  = 1'b1;
    apply_drive();

    if (active) begin
      // Outputs are checked from the second edge on, because flops behind a
      // random internal reset clear only at the first one
      #1 rst_n = 1'b0;
      next_cycle();
      while (cycle < -1) begin
        next_cycle();
        if (!port_outputs_low()) begin
          `TB_ERROR(("cycle %0d: a ready or valid is high in reset", cycle))
        end
        if (cycle == -3) rst_n <= 1'b1;
      end
      case (test_name)
        "axil_protocol": test_axil_protocol();
        "reset_ports":   test_reset_ports();
        default:         `TB_ERROR(("unknown test '%s'", test_name))
      endcase
      done <= 1'b1;
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      #1 apply_drive();
    end
  end

  // Time of day counts cycles
  assign tod_time = TOD_W'(cycle);

endmodule
