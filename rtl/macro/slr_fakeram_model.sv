// ============================================================================
// slr_fakeram_model.sv : behavioural core of the one-port fakeram models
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
  logic [WIDTH-1:0] read_word_q;

  // ----------------------------------------------------------------------------
  // Array
  // ----------------------------------------------------------------------------

  // A write replaces the word. The platform's behavioural model ORs the new
  // word into the old one, which a one-port SRAM does not do, so that is not
  // followed. Unknown control with ce_in high corrupts the array, as there.
  always_ff @(posedge clk) begin
    if (ce_in && $isunknown({we_in, addr_in})) begin
      for (int word = 0; word < WORDS; word++) begin
        memory_q[word] <= 'x;
      end
    end else if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
    end
  end

  // ----------------------------------------------------------------------------
  // Read port
  // ----------------------------------------------------------------------------

  // Every enabled cycle returns the old word at addr_in, writes included.
  // Idle cycles return the complement of the last word read where the
  // platform drives X, so that reliance on hold fails in two-state and
  // four-state simulation alike.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= memory_q[addr_in];
    end else begin
      rd_out <= ~read_word_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      read_word_q <= memory_q[addr_in];
    end
  end

endmodule
