// ============================================================================
// slr_ram_1r1w_chk.sv : bound assertions for slr_ram_1r1w
// ============================================================================

module slr_ram_1r1w_chk #(
    parameter  int WORDS  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input logic              clk,
    input logic              ren,
    input logic [ADDR_W-1:0] raddr,
    input logic [ WIDTH-1:0] rdata,
    input logic              wen,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata
);

  localparam int FLOP_BITS_MAX = 4096;
  localparam bit FLOPS = (WORDS * WIDTH <= FLOP_BITS_MAX);

  // Failure count, read by testbenches
  int unsigned failures = 0;

  // --------------------------------------------------------------------------
  // Shadow array
  // --------------------------------------------------------------------------

  // The array is not reset, so a word is compared only once it has been
  // written. Control is checked from the first cycle in which it is known.
  logic [WIDTH-1:0] shadow_q      [WORDS];
  bit               shadow_known_q[WORDS];
  bit               armed;
  bit               read_last;
  bit               read_known;
  logic [WIDTH-1:0] read_expect;

  initial begin
    armed      = 1'b0;
    read_last  = 1'b0;
    read_known = 1'b0;
    for (int word = 0; word < WORDS; word++) begin
      shadow_known_q[word] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!$isunknown({ren, wen})) begin
      armed <= 1'b1;
    end
    read_last <= (ren === 1'b1);
    if (ren === 1'b1 && !$isunknown(raddr) && int'(raddr) < WORDS) begin
      read_known  <= shadow_known_q[raddr];
      read_expect <= shadow_q[raddr];
    end
    if (wen === 1'b1 && !$isunknown(waddr) && int'(waddr) < WORDS) begin
      shadow_q[waddr]       <= wdata;
      shadow_known_q[waddr] <= !$isunknown(wdata);
    end
  end

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  a_control_known :
  assert property (@(posedge clk) armed |-> !$isunknown({ren, wen}))
  else begin
    failures++;
    $error("slr_ram_1r1w: unknown read or write enable");
  end

  a_read_address :
  assert property (@(posedge clk) armed && ren |-> !$isunknown(raddr) && int'(raddr) < WORDS)
  else begin
    failures++;
    $error("slr_ram_1r1w: read address %0h outside %0d words", $sampled(raddr), WORDS);
  end

  a_write_address :
  assert property (@(posedge clk) armed && wen |-> !$isunknown(waddr) && int'(waddr) < WORDS)
  else begin
    failures++;
    $error("slr_ram_1r1w: write address %0h outside %0d words", $sampled(waddr), WORDS);
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  // The word read is the one before a write of the same cycle
  a_read_data :
  assert property (@(posedge clk) read_last && read_known |-> rdata == read_expect)
  else begin
    failures++;
    $error("slr_ram_1r1w: read %h, expected %h", $sampled(rdata), $sampled(read_expect));
  end

  // Only the flop array holds its read data between reads
  if (FLOPS) begin : g_hold
    bit read_seen;

    initial read_seen = 1'b0;

    always @(posedge clk) begin
      if (ren === 1'b1) begin
        read_seen <= 1'b1;
      end
    end

    a_rdata_hold :
    assert property (@(posedge clk) read_seen && !read_last |-> $stable(rdata))
    else begin
      failures++;
      $error("slr_ram_1r1w: rdata changed without a read");
    end
  end

endmodule

bind slr_ram_1r1w slr_ram_1r1w_chk #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_slr_ram_1r1w_chk (
    .*
);
