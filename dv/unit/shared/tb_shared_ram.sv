// ============================================================================
// tb_shared_ram.sv : RAM wrapper bench for one shape
// ============================================================================

// UNUSEDSIGNAL is waived, because task arguments are plain integers, wider
// than the ports they drive.
/* verilator lint_off UNUSEDSIGNAL */

module tb_shared_ram #(
    parameter int WORDS      = 256,
    parameter int WIDTH      = 64,
    parameter int OPERATIONS = 3000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int ADDR_W = $clog2(WORDS);
  localparam int RUN_MAX = 6;
  localparam int HOLD_CHECKS_MIN = OPERATIONS / 8;

  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model             [WORDS];
  logic [ WIDTH-1:0] model_rdata;
  bit                model_rdata_known;
  int                last_read_address;
  int                hold_write_checks;
  int                hold_idle_checks;
  bit                previous_write;
  bit                previous_idle;

  slr_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value;
    for (int i = 0; i < WIDTH; i += 32) begin
      value[i+:32] = $urandom;
    end
    return value[WIDTH-1:0];
  endfunction

  task automatic access (bit enable, bit write, int address, logic [WIDTH-1:0] data);
    ce    = enable;
    we    = write;
    addr  = ADDR_W'(address);
    wdata = data;
    @(negedge clk);
    ce = 1'b0;
  endtask

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------

  // Runs of writes and idle cycles follow reads, so that rdata must hold its
  // word across several cycles in which the macros return something else.
  initial begin
    ce                = 1'b0;
    we                = 1'b0;
    addr              = '0;
    wdata             = '0;
    done              = 1'b0;
    last_read_address = 0;
    wait (rst_n);
    @(negedge clk);

    for (int address = 0; address < WORDS; address++) begin
      access (1'b1, 1'b1, address, random_word());
    end
    for (int i = 0; i < OPERATIONS; i++) begin
      int address;
      int run;
      address = $urandom_range(WORDS - 1, 0);
      run     = $urandom_range(RUN_MAX, 2);
      unique case ($urandom_range(
          6, 0
      ))
        0: access (1'b1, 1'b1, address, random_word());
        1: access (1'b0, $urandom_range(1, 0) == 1, address, random_word());
        // Read then write
        2: begin
          access (1'b1, 1'b0, address, random_word());
          access (1'b1, 1'b1, address, random_word());
        end
        3: access (1'b1, 1'b0, address, random_word());
        // Idle run
        4: begin
          repeat (run) begin
            access (1'b0, $urandom_range(1, 0) == 1, address, random_word());
          end
        end
        // Write run, the last word read included
        5: begin
          repeat (run - 1) begin
            access (1'b1, 1'b1, $urandom_range(WORDS - 1, 0), random_word());
          end
          access (1'b1, 1'b1, last_read_address, random_word());
        end
        // Write and idle cycles mixed
        6: begin
          repeat (run) begin
            access ($urandom_range(1, 0) == 1, 1'b1, $urandom_range(WORDS - 1, 0), random_word());
          end
        end
      endcase
    end
    @(negedge clk);
    $display("ram %0dx%0d: %0d hold checks after writes, %0d after idle cycles", WORDS, WIDTH,
             hold_write_checks, hold_idle_checks);
    if (hold_write_checks < HOLD_CHECKS_MIN || hold_idle_checks < HOLD_CHECKS_MIN) begin
      $error("ram %0dx%0d: %0d hold checks after writes and %0d after idle cycles, %0d each wanted",
             WORDS, WIDTH, hold_write_checks, hold_idle_checks, HOLD_CHECKS_MIN);
      errors++;
    end
    done = 1'b1;
  end

  // ----------------------------------------------------------------------------
  // Checking
  // ----------------------------------------------------------------------------

  // rdata shows the last word read from the cycle after the read on, also
  // through writes and idle cycles.
  initial begin
    errors            = 0;
    checks            = 0;
    hold_write_checks = 0;
    hold_idle_checks  = 0;
    previous_write    = 1'b0;
    previous_idle     = 1'b0;
    model_rdata_known = 1'b0;
  end

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (model_rdata_known) begin
          checks++;
          hold_write_checks += int'(previous_write);
          hold_idle_checks += int'(previous_idle);
          if (rdata !== model_rdata) begin
            $error("ram %0dx%0d: rdata %h, expected %h", WORDS, WIDTH, rdata, model_rdata);
            errors++;
          end
        end
        previous_write = ce && we;
        previous_idle  = !ce;
        if (ce && !we) begin
          model_rdata       = model[addr];
          model_rdata_known = 1'b1;
          last_read_address = int'(addr);
        end
        if (ce && we) begin
          model[addr] = wdata;
        end
      end
    end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
