// ============================================================================
// tb_shared_fifo.sv : FIFO bench against a queue
// ============================================================================

module tb_shared_fifo #(
    parameter int WIDTH      = 8,
    parameter int DEPTH      = 5,
    parameter int OPERATIONS = 3000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               push;
  logic [  WIDTH-1:0] push_data;
  logic               pop;
  logic [  WIDTH-1:0] pop_data;
  logic               full;
  logic               empty;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] model        [$];
  int                 bench_errors;

  slr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // Checker failures count as errors
  assign errors = bench_errors + int'(u_dut.u_slr_fifo_chk.failures);

  // The push bias changes every 200 cycles, so that the FIFO fills and drains.
  initial begin
    int push_percent;
    push      = 1'b0;
    pop       = 1'b0;
    push_data = '0;
    done      = 1'b0;
    wait (rst_n);
    @(negedge clk);
    for (int i = 0; i < OPERATIONS; i++) begin
      if (i % 200 == 0) begin
        push_percent = $urandom_range(90, 10);
      end
      push      = !full && ($urandom_range(99, 0) < push_percent);
      pop       = !empty && ($urandom_range(99, 0) >= push_percent);
      push_data = WIDTH'($urandom);
      @(negedge clk);
    end
    push = 1'b0;
    pop  = 1'b0;
    @(negedge clk);
    done = 1'b1;
  end

  initial begin
    bench_errors = 0;
    checks       = 0;
  end

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        checks++;
        if (int'(count) != model.size() || empty != (model.size() == 0)
          || full != (model.size() == DEPTH)
          || (model.size() != 0 && pop_data !== model[0])) begin
          $error("fifo %0d: count %0d full %b empty %b head %h, model holds %0d", DEPTH, count,
                 full, empty, pop_data, model.size());
          bench_errors++;
        end
        if (pop && model.size() != 0) begin
          void'(model.pop_front());
        end
        if (push) begin
          model.push_back(push_data);
        end
      end
    end

endmodule
