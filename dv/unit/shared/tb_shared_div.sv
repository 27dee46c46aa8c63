// ============================================================================
// tb_shared_div.sv : divider bench against integer division
// ============================================================================

// UNUSEDSIGNAL is waived, because task arguments are plain integers, wider
// than the ports they drive.
/* verilator lint_off UNUSEDSIGNAL */

module tb_shared_div
  import tb_shared_pkg::*;
#(
    parameter int DIVIDEND_W = 32,
    parameter int DIVISOR_W  = 16,
    parameter int QUOTIENT_W = 16,
    parameter int OPERATIONS = 2000,
    parameter bit EXHAUSTIVE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int TAG_W = 16;
  localparam int LATENCY = QUOTIENT_W + 1;

  typedef struct {
    logic [DIVIDEND_W-1:0] dividend;
    logic [DIVISOR_W-1:0]  divisor;
    logic [QUOTIENT_W-1:0] quotient;
    logic [TAG_W-1:0]      tag;
    longint                due;
  } expect_t;

  logic                     in_valid;
  logic    [DIVIDEND_W-1:0] in_dividend;
  logic    [ DIVISOR_W-1:0] in_divisor;
  logic    [     TAG_W-1:0] in_tag;
  logic                     out_valid;
  logic    [QUOTIENT_W-1:0] out_quotient;
  logic    [     TAG_W-1:0] out_tag;

  expect_t                  expected     [$];
  longint                   cycle;
  int                       bench_errors;

  slr_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W),
      .QUOTIENT_W(QUOTIENT_W),
      .TAG_W     (TAG_W)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_dividend (in_dividend),
      .in_divisor  (in_divisor),
      .in_tag      (in_tag),
      .out_valid   (out_valid),
      .out_quotient(out_quotient),
      .out_tag     (out_tag)
  );

  // Checker failures count as errors
  assign errors = bench_errors + int'(u_dut.u_slr_div_chk.failures);

  // ----------------------------------------------------------------------------
  // Reference
  // ----------------------------------------------------------------------------

  function automatic logic [QUOTIENT_W-1:0] model_quotient(logic [DIVIDEND_W-1:0] dividend,
                                                           logic [DIVISOR_W-1:0] divisor);
    longint unsigned quotient;
    longint unsigned quotient_max;
    quotient_max = (64'd1 << QUOTIENT_W) - 1;
    if (divisor == '0) begin
      return '1;
    end
    quotient = 64'(dividend) / 64'(divisor);
    return (quotient > quotient_max) ? '1 : QUOTIENT_W'(quotient);
  endfunction

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------

  task automatic send(logic [63:0] dividend, logic [63:0] divisor);
    in_valid    = 1'b1;
    in_dividend = DIVIDEND_W'(dividend);
    in_divisor  = DIVISOR_W'(divisor);
    in_tag      = in_tag + 1'b1;
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  task automatic send_corners();
    logic [63:0] dividend_max;
    logic [63:0] divisor_max;
    dividend_max = (DIVIDEND_W >= 64) ? '1 : (64'd1 << DIVIDEND_W) - 1;
    divisor_max  = (DIVISOR_W >= 64) ? '1 : (64'd1 << DIVISOR_W) - 1;
    send(0, 0);
    send(dividend_max, 0);
    send(1, 0);
    send(0, 1);
    send(dividend_max, 1);
    send(dividend_max, divisor_max);
    send(divisor_max, dividend_max);
    send(dividend_max - 1, dividend_max);
    for (int i = 0; i < 50; i++) begin
      logic [63:0] divisor;
      logic [63:0] boundary;
      divisor  = random_bits(DIVISOR_W) | 64'd1;
      // Around the saturation boundary
      boundary = divisor << QUOTIENT_W;
      if ((boundary >> QUOTIENT_W) == divisor && boundary <= dividend_max) begin
        send(boundary, divisor);
        send(boundary - 1, divisor);
      end
      send(divisor, divisor);
      send(divisor - 1, divisor);
      send(divisor * 3 + 2, divisor);
    end
  endtask

  initial begin
    in_valid    = 1'b0;
    in_dividend = '0;
    in_divisor  = '0;
    in_tag      = '0;
    done        = 1'b0;
    wait (rst_n);
    @(negedge clk);

    send_corners();

    for (int i = 0; i < OPERATIONS; i++) begin
      send(random_bits(DIVIDEND_W), random_bits(DIVISOR_W));
      if ($urandom_range(3, 0) == 0) begin
        repeat ($urandom_range(3, 1)) @(negedge clk);
      end
    end

    if (EXHAUSTIVE) begin
      for (longint dividend = 0; dividend < (64'd1 << DIVIDEND_W); dividend++) begin
        for (longint divisor = 0; divisor < (64'd1 << DIVISOR_W); divisor++) begin
          send(64'(dividend), 64'(divisor));
        end
      end
    end

    repeat (LATENCY + 2) @(negedge clk);
    if (expected.size() != 0) begin
      $error("div %0d/%0d/%0d: %0d results missing", DIVIDEND_W, DIVISOR_W, QUOTIENT_W,
             expected.size());
      bench_errors++;
    end
    done = 1'b1;
  end

  // ----------------------------------------------------------------------------
  // Checking
  // ----------------------------------------------------------------------------

  initial begin
    bench_errors = 0;
    checks       = 0;
    cycle        = 0;
  end

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        cycle++;
        if (in_valid) begin
          expected.push_back('{in_dividend, in_divisor, model_quotient(in_dividend, in_divisor),
                             in_tag, cycle + longint'(LATENCY)});
        end
        if (out_valid) begin
          if (expected.size() == 0) begin
            $error("div %0d/%0d/%0d: result without an operation", DIVIDEND_W, DIVISOR_W,
                   QUOTIENT_W);
            bench_errors++;
          end else begin
            expect_t item;
            item = expected.pop_front();
            checks++;
            if (out_quotient !== item.quotient || out_tag !== item.tag || cycle != item.due) begin
              $error(
                  "div %0d/%0d/%0d: %0d / %0d gave %0d tag %0d at %0d, expected %0d tag %0d at %0d",
                  DIVIDEND_W, DIVISOR_W, QUOTIENT_W, item.dividend, item.divisor, out_quotient,
                  out_tag, cycle, item.quotient, item.tag, item.due);
              bench_errors++;
            end
          end
        end else if (expected.size() != 0 && expected[0].due <= cycle) begin
          $error("div %0d/%0d/%0d: result for tag %0d missing at %0d", DIVIDEND_W, DIVISOR_W,
                 QUOTIENT_W, expected[0].tag, cycle);
          void'(expected.pop_front());
          bench_errors++;
        end
      end
    end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
