// ============================================================================
// slr_ram_sp.sv : one-port RAM wrapper, flops or fakeram macros
// ============================================================================

module slr_ram_sp #(
    parameter  int WORDS  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ----------------------------------------------------------------------------
  // Shape selection
  // ----------------------------------------------------------------------------

  typedef enum int {
    SHAPE_FLOPS,
    SHAPE_128X64,
    SHAPE_256X64,
    SHAPE_256X128,
    SHAPE_256X256,
    SHAPE_NONE
  } shape_e;

  localparam int FLOP_BITS_MAX = 4096;
  localparam int ROWS_MAX = 8;

  localparam shape_e SHAPE =
      (WORDS < 2 || WIDTH < 1) ? SHAPE_NONE :
      (WORDS * WIDTH <= FLOP_BITS_MAX) ? SHAPE_FLOPS :
      (WORDS <= 128) ? SHAPE_128X64 :
      (WORDS > 256 * ROWS_MAX) ? SHAPE_NONE :
      (WIDTH % 256 == 0) ? SHAPE_256X256 :
      (WIDTH % 128 == 0) ? SHAPE_256X128 : SHAPE_256X64;

  localparam int MACRO_WORDS = (SHAPE == SHAPE_128X64) ? 128 : 256;
  localparam int MACRO_WIDTH = (SHAPE == SHAPE_256X256) ? 256 : (SHAPE == SHAPE_256X128) ? 128 : 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int ROW_SLOTS = (ROWS > 1) ? 1 << ROW_W : 1;
  localparam int TILE_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int FULL_ADDR_W = MACRO_ADDR_W + ROW_W;

  if (SHAPE == SHAPE_NONE) begin : g_unsupported
    $error("slr_ram_sp: no mapping for WORDS=%0d WIDTH=%0d", WORDS, WIDTH);

  end else if (SHAPE == SHAPE_FLOPS) begin : g_flops
    // --------------------------------------------------------------------------
    // Flop array
    // --------------------------------------------------------------------------

    logic [WIDTH-1:0] memory_q[WORDS];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (ce && we) begin
        memory_q[addr] <= wdata;
      end
    end

    // Read data, held until the next read
    always_ff @(posedge clk) begin
      if (ce && !we) begin
        rdata_q <= memory_q[addr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macros
    // --------------------------------------------------------------------------
    // Macro tiles
    // --------------------------------------------------------------------------

    logic [ FULL_ADDR_W-1:0] addr_full;
    logic [       ROW_W-1:0] addr_row;
    logic [MACRO_ADDR_W-1:0] addr_macro;
    logic [  TILE_WIDTH-1:0] wdata_tile;
    logic [        ROWS-1:0] row_ce;
    logic [       WIDTH-1:0] rdata_macro;
    logic                    read_last_q;
    logic [       WIDTH-1:0] rdata_hold_q;

    // UNUSEDSIGNAL is waived, because the top columns of the last macro are
    // never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  TILE_WIDTH-1:0] rdata_tile   [ROW_SLOTS];
    /* verilator lint_on UNUSEDSIGNAL */

    assign addr_full  = FULL_ADDR_W'(addr);
    assign addr_row   = addr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
    assign addr_macro = addr_full[MACRO_ADDR_W-1:0];
    assign wdata_tile = TILE_WIDTH'(wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_ce[row] = ce && (addr_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_col
        localparam int LSB = column * MACRO_WIDTH;

        if (SHAPE == SHAPE_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[row]),
              .we_in  (we),
              .addr_in(addr_macro),
              .wd_in  (wdata_tile[LSB+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][LSB+:MACRO_WIDTH])
          );
        end else if (SHAPE == SHAPE_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[row]),
              .we_in  (we),
              .addr_in(addr_macro),
              .wd_in  (wdata_tile[LSB+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][LSB+:MACRO_WIDTH])
          );
        end else if (SHAPE == SHAPE_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[row]),
              .we_in  (we),
              .addr_in(addr_macro),
              .wd_in  (wdata_tile[LSB+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][LSB+:MACRO_WIDTH])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce[row]),
              .we_in  (we),
              .addr_in(addr_macro),
              .wd_in  (wdata_tile[LSB+:MACRO_WIDTH]),
              .rd_out (rdata_tile[row][LSB+:MACRO_WIDTH])
          );
        end
      end
    end

    // Row select
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] read_row_q;

      // Empty row slots read zero
      for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_row_empty
        assign rdata_tile[row] = '0;
      end

      // Row of the last read
      always_ff @(posedge clk) begin
        if (ce && !we) begin
          read_row_q <= addr_row;
        end
      end

      assign rdata_macro = rdata_tile[read_row_q][WIDTH-1:0];

    end else begin : g_single_row
      assign rdata_macro = rdata_tile[0][WIDTH-1:0];
    end

    // --------------------------------------------------------------------------
    // Read hold
    // --------------------------------------------------------------------------

    // The macros change rd_out after a write or an idle cycle, so rdata is the
    // macro output only in the cycle after a read and the held word otherwise.
    // read_last_q is not reset, because it follows ce every cycle and rdata
    // has no defined value before the first read.
    always_ff @(posedge clk) begin
      read_last_q <= ce && !we;
    end

    always_ff @(posedge clk) begin
      if (read_last_q) begin
        rdata_hold_q <= rdata_macro;
      end
    end

    assign rdata = read_last_q ? rdata_macro : rdata_hold_q;
  end

endmodule
