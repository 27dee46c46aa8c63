// ============================================================================
// fakeregfile_128x64.sv : simulation model of the 128 x 64 1R1W macro
// ============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int WORDS = 128;
  localparam int WIDTH = 64;

  logic [WIDTH-1:0] memory_q[WORDS];
  logic [WIDTH-1:0] read_word_q;

  // ----------------------------------------------------------------------------
  // Write port
  // ----------------------------------------------------------------------------

  // A bit is written where its wmask_in bit is 1 and kept where it is 0.
  // Unknown write control corrupts the whole array.
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < WORDS; word++) begin
        memory_q[word] <= 'x;
      end
    end else if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // ----------------------------------------------------------------------------
  // Read port
  // ----------------------------------------------------------------------------

  // A read returns the word as it was before a write of the same edge, so a
  // read of the word being written gives the old word. rdata_out is defined
  // only in the cycle after a read. Idle cycles return the complement of the
  // last word read, so that reliance on hold fails in two-state and
  // four-state simulation alike.
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end else begin
      rdata_out <= ~read_word_q;
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      read_word_q <= memory_q[raddr_in];
    end
  end

endmodule
