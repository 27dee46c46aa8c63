// ============================================================================
// tb_shared_rst_sync.sv : reset synchronizer bench
// ============================================================================

module tb_shared_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   checks
);

  logic reset_in_n;
  logic rst_sync_n;

  slr_rst_sync #(
      .STAGES(STAGES)
  ) u_dut (
      .clk       (clk),
      .rst_n     (reset_in_n),
      .rst_sync_n(rst_sync_n)
  );

  task automatic expect_output(logic value, string when);
    checks++;
    if (rst_sync_n !== value) begin
      $error("rst_sync %0d: rst_sync_n %b %s, expected %b", STAGES, rst_sync_n, when, value);
      errors++;
    end
  endtask

  initial begin
    errors     = 0;
    checks     = 0;
    done       = 1'b0;
    reset_in_n = 1'b0;
    wait (rst_n);
    for (int i = 0; i < 20; i++) begin
      // Release, then count edges
      @(negedge clk);
      repeat ($urandom_range(4, 1)) #1;
      reset_in_n = 1'b1;
      for (int edge_count = 1; edge_count <= STAGES; edge_count++) begin
        @(posedge clk);
        #1;
        expect_output((edge_count == STAGES) ? 1'b1 : 1'b0, "after a release edge");
      end
      repeat ($urandom_range(5, 0)) @(posedge clk);

      // Asynchronous assertion
      repeat ($urandom_range(9, 1)) #1;
      reset_in_n = 1'b0;
      #1;
      expect_output(1'b0, "right after assertion");
      repeat ($urandom_range(3, 0)) @(posedge clk);
    end
    done = 1'b1;
  end

endmodule
