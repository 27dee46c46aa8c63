// ============================================================================
// tb_directed.sv : directed tests with expected values from the specification
// ============================================================================

`include "tb_macros.svh"

module tb_directed
  import tb_common_pkg::*;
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

  tb_axil_if                    axil
);

  string test_name;

  // --------------------------------------------------------------------------
  // Drives
  // --------------------------------------------------------------------------
  // Tasks set the inputs of the next cycle here, and one process applies them
  // one time unit after each rising edge, as the register port master does.
  // Nonblocking assignments from several places in loops commit in a fixed
  // order in Verilator, not in the order they ran.
  typedef struct packed {
    logic [CHANNELS-1:0] adc_trigger;
    logic                s_nav_tvalid;
    logic [NAV_W-1:0]    s_nav_tdata;
  } drive_t;

  drive_t drive;

  function automatic void apply_drive();
    adc_trigger  = drive.adc_trigger;
    s_nav_tvalid = drive.s_nav_tvalid;
    s_nav_tdata  = drive.s_nav_tdata;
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
    return axil.quiet() && s_nav_tready === 1'b0 && m_rec_tvalid === 1'b0 &&
           shot_seq_valid === 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Register port
  // --------------------------------------------------------------------------
  // A register answers in the cycle after the later handshake, a table window
  // within TABLE_RESPONSE_LIMIT cycles of that cycle. Every request must be
  // taken in the cycle it is first presented.
  task automatic check_status(input logic [DATA_W-1:0] expected, input string what);
    axil.check_read(REG_STATUS, expected, {"STATUS ", what});
  endtask

  // Polls STATUS until COMMIT_BUSY clears, at most IDLE_COMMIT_LIMIT cycles
  // after the cycle given
  task automatic wait_commit_done(input longint since, input string what);
    logic [DATA_W-1:0] data;
    do begin
      axil.read(REG_STATUS, data);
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
    drive.s_nav_tvalid = 1'b0;
    axil.idle();
    if (mid_cycle) begin
      #2;
      apply_drive();
      axil.apply();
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
      axil.write(addr, new_value, '1, RESP_OKAY);
      axil.read(addr, data);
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
    axil.check_read(addr, new_value, {what, ", after the first-cycle write"});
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
    active              = $value$plusargs("test=%s", test_name);
    done                = 1'b0;
    rst_n               = 1'b1;
    adc_data            = '0;
    adc_valid           = '1;
    t0_data             = '0;
    t0_valid            = 1'b1;
    m_rec_tready        = 1'b1;
    drive               = '0;
    axil.ready_expected = 1'b1;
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
