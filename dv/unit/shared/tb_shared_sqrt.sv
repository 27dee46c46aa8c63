// ============================================================================
// tb_shared_sqrt.sv : square root bench against a real-valued root
// ============================================================================

// UNUSEDSIGNAL is waived, because task arguments are plain integers, wider
// than the ports they drive.
/* verilator lint_off UNUSEDSIGNAL */

module tb_shared_sqrt
  import tb_shared_pkg::*;
#(
    parameter int IN_W       = 32,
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
  localparam int OUT_W = IN_W / 2;
  localparam int LATENCY = IN_W / 2;

  typedef struct {
    logic [IN_W-1:0]  radicand;
    logic [OUT_W-1:0] root;
    logic [TAG_W-1:0] tag;
    longint           due;
  } expect_t;

  logic                in_valid;
  logic    [ IN_W-1:0] in_radicand;
  logic    [TAG_W-1:0] in_tag;
  logic                out_valid;
  logic    [OUT_W-1:0] out_root;
  logic    [TAG_W-1:0] out_tag;

  expect_t             expected     [$];
  longint              cycle;
  int                  bench_errors;

  slr_sqrt #(
      .IN_W (IN_W),
      .TAG_W(TAG_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_radicand(in_radicand),
      .in_tag     (in_tag),
      .out_valid  (out_valid),
      .out_root   (out_root),
      .out_tag    (out_tag)
  );

  // Checker failures count as errors
  assign errors = bench_errors + int'(u_dut.u_slr_sqrt_chk.failures);

  // ----------------------------------------------------------------------------
  // Reference
  // ----------------------------------------------------------------------------

  function automatic logic [OUT_W-1:0] model_root(logic [IN_W-1:0] radicand);
    longint unsigned value;
    longint unsigned root;
    value = 64'(radicand);
    root  = 64'($rtoi($sqrt($itor(value))));
    while (root * root > value) begin
      root--;
    end
    while ((root + 1) * (root + 1) <= value) begin
      root++;
    end
    return OUT_W'(root);
  endfunction

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------

  task automatic send(logic [63:0] radicand);
    in_valid    = 1'b1;
    in_radicand = IN_W'(radicand);
    in_tag      = in_tag + 1'b1;
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  initial begin
    logic [63:0] radicand_max;
    in_valid     = 1'b0;
    in_radicand  = '0;
    in_tag       = '0;
    done         = 1'b0;
    radicand_max = (64'd1 << IN_W) - 1;
    wait (rst_n);
    @(negedge clk);

    // Corner radicands
    for (int i = 0; i < 10; i++) begin
      send(64'(i));
    end
    send(radicand_max);
    send(radicand_max - 1);
    for (int i = 0; i < 100; i++) begin
      logic [63:0] root;
      root = (i == 0) ? (64'd1 << OUT_W) - 1 : random_bits(OUT_W);
      send(root * root);
      if (root != 0) begin
        send(root * root - 1);
      end
    end

    for (int i = 0; i < OPERATIONS; i++) begin
      send(random_bits(IN_W));
      if ($urandom_range(3, 0) == 0) begin
        repeat ($urandom_range(3, 1)) @(negedge clk);
      end
    end

    if (EXHAUSTIVE) begin
      for (longint radicand = 0; radicand < (64'd1 << IN_W); radicand++) begin
        send(64'(radicand));
      end
    end

    repeat (LATENCY + 2) @(negedge clk);
    if (expected.size() != 0) begin
      $error("sqrt %0d: %0d results missing", IN_W, expected.size());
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
          expected.push_back('{in_radicand, model_root(in_radicand), in_tag,
                             cycle + longint'(LATENCY)});
        end
        if (out_valid) begin
          if (expected.size() == 0) begin
            $error("sqrt %0d: result without an operation", IN_W);
            bench_errors++;
          end else begin
            expect_t item;
            item = expected.pop_front();
            checks++;
            if (out_root !== item.root || out_tag !== item.tag || cycle != item.due) begin
              $error("sqrt %0d: root of %0d gave %0d tag %0d at %0d, expected %0d tag %0d at %0d",
                     IN_W, item.radicand, out_root, out_tag, cycle, item.root, item.tag, item.due);
              bench_errors++;
            end
          end
        end else if (expected.size() != 0 && expected[0].due <= cycle) begin
          $error("sqrt %0d: result for tag %0d missing at %0d", IN_W, expected[0].tag, cycle);
          void'(expected.pop_front());
          bench_errors++;
        end
      end
    end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
