// ============================================================================
// tb_shared.sv : unit tests of the shared modules
// ============================================================================

module tb_shared;

  localparam int TESTS = 23;
  localparam longint CYCLE_LIMIT = 400_000;

  logic               clk;
  logic               rst_n;
  logic   [TESTS-1:0] done;
  int                 errors[TESTS];
  int                 checks[TESTS];
  string              names [TESTS];
  longint             cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Reset release between edges
  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
  end

  // ----------------------------------------------------------------------------
  // Divider
  // ----------------------------------------------------------------------------

  tb_shared_div #(
      .DIVIDEND_W(32),
      .DIVISOR_W (16),
      .QUOTIENT_W(16),
      .OPERATIONS(4000)
  ) u_div_32_16_16 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_shared_div #(
      .DIVIDEND_W(8),
      .DIVISOR_W (4),
      .QUOTIENT_W(4),
      .OPERATIONS(100),
      .EXHAUSTIVE(1'b1)
  ) u_div_8_4_4 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_shared_div #(
      .DIVIDEND_W(12),
      .DIVISOR_W (20),
      .QUOTIENT_W(16),
      .OPERATIONS(3000)
  ) u_div_12_20_16 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_shared_div #(
      .DIVIDEND_W(32),
      .DIVISOR_W (32),
      .QUOTIENT_W(32),
      .OPERATIONS(3000)
  ) u_div_32_32_32 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  tb_shared_div #(
      .DIVIDEND_W(24),
      .DIVISOR_W (12),
      .QUOTIENT_W(2),
      .OPERATIONS(3000)
  ) u_div_24_12_2 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  // ----------------------------------------------------------------------------
  // Square root
  // ----------------------------------------------------------------------------

  tb_shared_sqrt #(
      .IN_W      (4),
      .OPERATIONS(50),
      .EXHAUSTIVE(1'b1)
  ) u_sqrt_4 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  tb_shared_sqrt #(
      .IN_W      (16),
      .OPERATIONS(100),
      .EXHAUSTIVE(1'b1)
  ) u_sqrt_16 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );

  tb_shared_sqrt #(
      .IN_W      (32),
      .OPERATIONS(4000)
  ) u_sqrt_32 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[7]),
      .errors(errors[7]),
      .checks(checks[7])
  );

  tb_shared_sqrt #(
      .IN_W      (48),
      .OPERATIONS(3000)
  ) u_sqrt_48 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[8]),
      .errors(errors[8]),
      .checks(checks[8])
  );

  // ----------------------------------------------------------------------------
  // Table reader
  // ----------------------------------------------------------------------------

  tb_shared_table #(
      .BIN_W(12)
  ) u_table_12 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[9]),
      .errors(errors[9]),
      .checks(checks[9])
  );

  tb_shared_table #(
      .BIN_W(11)
  ) u_table_11 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[21]),
      .errors(errors[21]),
      .checks(checks[21])
  );

  tb_shared_table #(
      .BIN_W(10)
  ) u_table_10 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[22]),
      .errors(errors[22]),
      .checks(checks[22])
  );

  // ----------------------------------------------------------------------------
  // RAM wrapper shapes
  // ----------------------------------------------------------------------------

  tb_shared_ram #(
      .WORDS(16),
      .WIDTH(8)
  ) u_ram_16x8 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[10]),
      .errors(errors[10]),
      .checks(checks[10])
  );

  tb_shared_ram #(
      .WORDS(256),
      .WIDTH(64)
  ) u_ram_256x64 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[11]),
      .errors(errors[11]),
      .checks(checks[11])
  );

  tb_shared_ram #(
      .WORDS(128),
      .WIDTH(160)
  ) u_ram_128x160 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[12]),
      .errors(errors[12]),
      .checks(checks[12])
  );

  tb_shared_ram #(
      .WORDS(256),
      .WIDTH(640)
  ) u_ram_256x640 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[13]),
      .errors(errors[13]),
      .checks(checks[13])
  );

  tb_shared_ram #(
      .WORDS(600),
      .WIDTH(72)
  ) u_ram_600x72 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[14]),
      .errors(errors[14]),
      .checks(checks[14])
  );

  tb_shared_ram #(
      .WORDS(256),
      .WIDTH(512)
  ) u_ram_256x512 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[15]),
      .errors(errors[15]),
      .checks(checks[15])
  );

  // ----------------------------------------------------------------------------
  // FIFO
  // ----------------------------------------------------------------------------

  tb_shared_fifo #(
      .WIDTH(8),
      .DEPTH(2)
  ) u_fifo_2 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[16]),
      .errors(errors[16]),
      .checks(checks[16])
  );

  tb_shared_fifo #(
      .WIDTH(12),
      .DEPTH(5)
  ) u_fifo_5 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[17]),
      .errors(errors[17]),
      .checks(checks[17])
  );

  tb_shared_fifo #(
      .WIDTH(256),
      .DEPTH(16)
  ) u_fifo_16 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[18]),
      .errors(errors[18]),
      .checks(checks[18])
  );

  // ----------------------------------------------------------------------------
  // Reset synchronizer
  // ----------------------------------------------------------------------------

  tb_shared_rst_sync #(
      .STAGES(2)
  ) u_rst_sync_2 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[19]),
      .errors(errors[19]),
      .checks(checks[19])
  );

  tb_shared_rst_sync #(
      .STAGES(3)
  ) u_rst_sync_3 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[20]),
      .errors(errors[20]),
      .checks(checks[20])
  );

  // ----------------------------------------------------------------------------
  // Summary
  // ----------------------------------------------------------------------------

  initial begin
    int passed;
    int failed;
    names = '{
        "div 32/16/16",
        "div 8/4/4 exhaustive",
        "div 12/20/16",
        "div 32/32/32",
        "div 24/12/2",
        "sqrt 4 exhaustive",
        "sqrt 16 exhaustive",
        "sqrt 32",
        "sqrt 48",
        "table reader 12-bit bins",
        "ram 16x8",
        "ram 256x64",
        "ram 128x160",
        "ram 256x640",
        "ram 600x72",
        "ram 256x512",
        "fifo 2",
        "fifo 5",
        "fifo 16",
        "rst_sync 2",
        "rst_sync 3",
        "table reader 11-bit bins",
        "table reader 10-bit bins"
    };

    cycle = 0;
    while (done !== '1 && cycle < CYCLE_LIMIT) begin
      @(posedge clk);
      cycle++;
    end
    if (done !== '1) begin
      $error("tb_shared: cycle limit of %0d reached", CYCLE_LIMIT);
    end

    passed = 0;
    failed = 0;
    for (int i = 0; i < TESTS; i++) begin
      // A test that checked nothing has not passed.
      if (done[i] && errors[i] == 0 && checks[i] > 0) begin
        passed++;
        $display("PASS %s (%0d checks)", names[i], checks[i]);
      end else begin
        failed++;
        $display("FAIL %s (%0d errors, %0d checks, done %b)", names[i], errors[i], checks[i],
                 done[i]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);

    // Checker failures are counted in errors, so that a failed assertion is
    // never followed by the pass line.
    if (failed != 0) begin
      $display("TEST FAILED");
      $fatal(1, "tb_shared: %0d tests failed", failed);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
