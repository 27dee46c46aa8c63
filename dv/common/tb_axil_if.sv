// ============================================================================
// tb_axil_if.sv : AXI4-Lite master of the testbenches
// ============================================================================

`include "tb_macros.svh"

interface tb_axil_if
  import tb_common_pkg::*;
#(
  parameter int ADDR_W = 12,
  parameter int DATA_W = 32
) (
  input logic   clk,
  input longint cycle
);

  localparam int     STRB_W           = DATA_W / 8;
  localparam longint RESPONSE_TIMEOUT = 256;

  // --------------------------------------------------------------------------
  // Port
  // --------------------------------------------------------------------------
  logic [ADDR_W-1:0] awaddr;
  logic              awvalid;
  logic              awready;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic              wvalid;
  logic              wready;
  logic [1:0]        bresp;
  logic              bvalid;
  logic              bready;
  logic [ADDR_W-1:0] araddr;
  logic              arvalid;
  logic              arready;
  logic [DATA_W-1:0] rdata;
  logic [1:0]        rresp;
  logic              rvalid;
  logic              rready;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  // With ready_expected set, a request presented while its ready is low is an
  // error. The bench sets it at time 0, so it starts clear here.
  /* verilator lint_off PROCASSINIT */
  bit ready_expected = 1'b0;
  /* verilator lint_on PROCASSINIT */
  bit trace;

  // --------------------------------------------------------------------------
  // Drives
  // --------------------------------------------------------------------------
  // Tasks set the outputs of the next cycle here, and one process applies them
  // one time unit after each rising edge, so the order in which tasks run
  // within a time step never matters.
  typedef struct packed {
    logic [ADDR_W-1:0] awaddr;
    logic              awvalid;
    logic [DATA_W-1:0] wdata;
    logic [STRB_W-1:0] wstrb;
    logic              wvalid;
    logic              bready;
    logic [ADDR_W-1:0] araddr;
    logic              arvalid;
    logic              rready;
  } drive_t;

  drive_t drive;

  // A channel's address, data and strobes matter only while its valid is
  // high. While it is low they carry the inverse of the last access's, every
  // bit changed, so a slave that copies them after the handshake stores a
  // wrong value.
  function automatic void apply();
    awaddr  = drive.awvalid ? drive.awaddr : ~drive.awaddr;
    awvalid = drive.awvalid;
    wdata   = drive.wvalid ? drive.wdata : ~drive.wdata;
    wstrb   = drive.wvalid ? drive.wstrb : ~drive.wstrb;
    wvalid  = drive.wvalid;
    bready  = drive.bready;
    araddr  = drive.arvalid ? drive.araddr : ~drive.araddr;
    arvalid = drive.arvalid;
    rready  = drive.rready;
  endfunction

  // No request, every response taken
  function automatic void idle();
    drive.awvalid = 1'b0;
    drive.wvalid  = 1'b0;
    drive.arvalid = 1'b0;
    drive.bready  = 1'b1;
    drive.rready  = 1'b1;
  endfunction

  // Every ready and valid of the slave low
  function automatic bit quiet();
    return awready === 1'b0 && wready === 1'b0 && arready === 1'b0 && bvalid === 1'b0 &&
           rvalid === 1'b0;
  endfunction

  initial begin
    trace       = $test$plusargs("axil_trace");
    drive       = '0;
    drive.wstrb = '1;
    idle();
    apply();
    forever begin
      @(posedge clk);
      #1 apply();
    end
  end

  // --------------------------------------------------------------------------
  // Accesses
  // --------------------------------------------------------------------------
  // Every task starts and ends just after a rising edge: `cycle` is the cycle
  // that has just ended, and the drives set now land in cycle + 1. A response
  // must rise in the cycle after the later handshake, or response_slack
  // cycles after that at the latest. Each access pushes the watchdog out by
  // its own time limit.
  function automatic string prefix(string what);
    return (what == "") ? "" : {what, ": "};
  endfunction

  function automatic string late_text(string kind, logic [ADDR_W-1:0] addr, int response_slack);
    if (response_slack == 0) begin
      return $sformatf("no %s response for 0x%0h in the cycle after its handshake", kind, addr);
    end
    return $sformatf("no %s response for 0x%0h within %0d cycles of the cycle after its handshake",
                     kind, addr, response_slack);
  endfunction

  // Write with each half presented after its own delay
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       input logic [STRB_W-1:0] strb, input logic [1:0] resp,
                       input string what = "", input int aw_delay = 0, input int w_delay = 0,
                       input int b_delay = 0, input int response_slack = 0);
    string  where;
    longint first;
    longint aw_at;
    longint w_at;
    longint b_first;
    longint later;
    bit     aw_done;
    bit     w_done;
    bit     b_done;

    push_deadline(cycle + RESPONSE_TIMEOUT + longint'(aw_delay) + longint'(w_delay) +
                  longint'(b_delay));
    where   = prefix(what);
    first   = cycle + 1;
    aw_done = 1'b0;
    w_done  = 1'b0;
    b_done  = 1'b0;
    aw_at   = -1;
    w_at    = -1;
    b_first = -1;
    later   = -1;
    drive.awaddr  = addr;
    drive.wdata   = data;
    drive.wstrb   = strb;
    drive.awvalid = aw_delay == 0;
    drive.wvalid  = w_delay == 0;
    drive.bready  = b_delay == 0;
    while (!b_done) begin
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1'b1;
        aw_at   = cycle;
      end else if (awvalid && ready_expected) begin
        `TB_ERROR(("cycle %0d: %swrite address 0x%0h presented while s_axil_awready is low",
                   cycle, where, addr))
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        w_at   = cycle;
      end else if (wvalid && ready_expected) begin
        `TB_ERROR(("cycle %0d: %swrite data for 0x%0h presented while s_axil_wready is low",
                   cycle, where, addr))
      end
      if (aw_done && w_done && later < 0) later = cycle;
      if (bvalid === 1'b1 && b_first < 0) begin
        b_first = cycle;
        if (later < 0 || later == cycle) begin
          `TB_ERROR(("cycle %0d: %swrite response for 0x%0h before both halves were taken",
                     cycle, where, addr))
        end
      end
      if (later >= 0 && b_first < 0 && cycle == later + 1 + longint'(response_slack)) begin
        `TB_ERROR(("cycle %0d: %s%s", cycle, where, late_text("write", addr, response_slack)))
      end
      if (cycle > first + RESPONSE_TIMEOUT) begin
        `TB_ERROR(("cycle %0d: %swrite to 0x%0h not answered after %0d cycles (awready %0b, wready %0b)",
                   cycle, where, addr, RESPONSE_TIMEOUT, awready, wready))
        break;
      end
      if (bvalid === 1'b1 && bready) begin
        b_done = 1'b1;
        if (trace) begin
          $display("cycle %0d: write 0x%0h <- 0x%08h strobe %4b: aw %0d w %0d resp %0d", cycle,
                   addr, data, strb, aw_at, w_at, bresp);
        end
        if (bresp !== resp) begin
          `TB_ERROR(("cycle %0d: %swrite 0x%08h (strobe %4b) to 0x%0h answered %0d, expected %0d",
                     cycle, where, data, strb, addr, bresp, resp))
        end
      end
      drive.awvalid = !aw_done && (cycle + 1 >= first + longint'(aw_delay));
      drive.wvalid  = !w_done && (cycle + 1 >= first + longint'(w_delay));
      drive.bready  = (b_first >= 0) ? (cycle + 1 >= b_first + longint'(b_delay)) : (b_delay == 0);
    end
    drive.awvalid = 1'b0;
    drive.wvalid  = 1'b0;
    drive.bready  = 1'b1;
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      input logic [1:0] resp = RESP_OKAY, input string what = "",
                      input int r_delay = 0, input int response_slack = 0);
    string  where;
    longint first;
    longint ar_at;
    longint r_first;
    bit     r_done;

    push_deadline(cycle + RESPONSE_TIMEOUT + longint'(r_delay));
    where   = prefix(what);
    first   = cycle + 1;
    ar_at   = -1;
    r_first = -1;
    r_done  = 1'b0;
    data    = '0;
    drive.araddr  = addr;
    drive.arvalid = 1'b1;
    drive.rready  = r_delay == 0;
    while (!r_done) begin
      @(posedge clk);
      if (arvalid && arready) begin
        ar_at = cycle;
      end else if (arvalid && ready_expected) begin
        `TB_ERROR(("cycle %0d: %sread address 0x%0h presented while s_axil_arready is low",
                   cycle, where, addr))
      end
      if (rvalid === 1'b1 && r_first < 0) begin
        r_first = cycle;
        if (ar_at < 0 || ar_at == cycle) begin
          `TB_ERROR(("cycle %0d: %sread response for 0x%0h before its address was taken", cycle,
                     where, addr))
        end
      end
      if (ar_at >= 0 && r_first < 0 && cycle == ar_at + 1 + longint'(response_slack)) begin
        `TB_ERROR(("cycle %0d: %s%s", cycle, where, late_text("read", addr, response_slack)))
      end
      if (cycle > first + RESPONSE_TIMEOUT) begin
        `TB_ERROR(("cycle %0d: %sread of 0x%0h not answered after %0d cycles (arready %0b)",
                   cycle, where, addr, RESPONSE_TIMEOUT, arready))
        break;
      end
      if (rvalid === 1'b1 && rready) begin
        r_done = 1'b1;
        data   = rdata;
        if (trace) begin
          $display("cycle %0d: read 0x%0h -> 0x%08h: ar %0d resp %0d", cycle, addr, data, ar_at,
                   rresp);
        end
        if (rresp !== resp) begin
          `TB_ERROR(("cycle %0d: %sread of 0x%0h answered %0d, expected %0d", cycle, where, addr,
                     rresp, resp))
        end
      end
      drive.arvalid = ar_at < 0;
      drive.rready  = (r_first >= 0) ? (cycle + 1 >= r_first + longint'(r_delay)) : (r_delay == 0);
    end
    drive.arvalid = 1'b0;
    drive.rready  = 1'b1;
  endtask

  // Read and compare under a mask
  task automatic check_read(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] expected,
                            input string what, input logic [DATA_W-1:0] mask = '1,
                            input logic [1:0] resp = RESP_OKAY, input int response_slack = 0);
    logic [DATA_W-1:0] data;
    read(addr, data, resp, what, 0, response_slack);
    if ((data & mask) !== (expected & mask)) begin
      `TB_ERROR(("cycle %0d: %s: read of 0x%0h gave 0x%08h, expected 0x%08h under mask 0x%08h",
                 cycle, what, addr, data, expected, mask))
    end
  endtask

  task automatic write_ok(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                          input string what);
    write(addr, data, '1, RESP_OKAY, what);
  endtask

endinterface
