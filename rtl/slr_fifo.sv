// ============================================================================
// slr_fifo.sv : show-ahead synchronous FIFO in flops
// ============================================================================

module slr_fifo #(
    parameter  int WIDTH     = 8,
    parameter  int DEPTH     = 4,
    localparam int POINTER_W = $clog2(DEPTH),
    localparam int COUNT_W   = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               full,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  if (DEPTH < 2 || DEPTH > 32) begin : g_bad_depth
    $error("slr_fifo: DEPTH must lie in 2..32");
  end

  logic                 write_enable;
  logic                 read_enable;
  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [  COUNT_W-1:0] count_q;
  logic [    WIDTH-1:0] memory_q        [DEPTH];

  // A push while full is dropped, even with a pop in the same cycle.
  assign write_enable = push && !full;
  assign read_enable  = pop && !empty;

  // ----------------------------------------------------------------------------
  // Pointers and occupancy
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (write_enable) begin
      write_pointer_q <= (write_pointer_q == POINTER_W'(DEPTH - 1)) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (read_enable) begin
      read_pointer_q <= (read_pointer_q == POINTER_W'(DEPTH - 1)) ? '0 : read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (write_enable != read_enable) begin
      count_q <= write_enable ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Storage
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory_q[write_pointer_q] <= push_data;
    end
  end

  // Output ports
  assign pop_data = memory_q[read_pointer_q];
  assign full     = (count_q == COUNT_W'(DEPTH));
  assign empty    = (count_q == '0);
  assign count    = count_q;

endmodule
