// ============================================================================
// slr_fakeram_model.sv
// Behavioural core of the one-port fakeram models
// ============================================================================

module slr_fakeram_model #(
    parameter  int WORDS  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory_q[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
    end
  end

  // Read port, held between reads
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= memory_q[addr_in];
    end
  end

endmodule
