// ============================================================================
// slr_ram_1r1w.sv : one-read one-write RAM wrapper, flops or regfile macros
// ============================================================================

module slr_ram_1r1w #(
    parameter  int WORDS  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              wen,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // ----------------------------------------------------------------------------
  // Shape selection
  // ----------------------------------------------------------------------------

  typedef enum int {
    SHAPE_FLOPS,
    SHAPE_128X64,
    SHAPE_NONE
  } shape_e;

  localparam int FLOP_BITS_MAX = 4096;

  localparam shape_e SHAPE =
      (WORDS < 2 || WIDTH < 1) ? SHAPE_NONE :
      (WORDS * WIDTH <= FLOP_BITS_MAX) ? SHAPE_FLOPS : SHAPE_128X64;

  localparam int MACRO_WORDS = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_WORDS);
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int ROW_SLOTS = (ROWS > 1) ? 1 << ROW_W : 1;
  localparam int TILE_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int FULL_ADDR_W = MACRO_ADDR_W + ROW_W;

  if (SHAPE == SHAPE_NONE) begin : g_unsupported
    $error("slr_ram_1r1w: no mapping for WORDS=%0d WIDTH=%0d", WORDS, WIDTH);

  end else if (SHAPE == SHAPE_FLOPS) begin : g_flops
    // --------------------------------------------------------------------------
    // Flop array
    // --------------------------------------------------------------------------

    logic [WIDTH-1:0] memory_q[WORDS];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (wen) begin
        memory_q[waddr] <= wdata;
      end
    end

    // Read data, held until the next read. A read of the word written at the
    // same edge returns the old word, as the macros do.
    always_ff @(posedge clk) begin
      if (ren) begin
        rdata_q <= memory_q[raddr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macros
    // --------------------------------------------------------------------------
    // Macro tiles
    // --------------------------------------------------------------------------

    logic [ FULL_ADDR_W-1:0] raddr_full;
    logic [ FULL_ADDR_W-1:0] waddr_full;
    logic [       ROW_W-1:0] raddr_row;
    logic [       ROW_W-1:0] waddr_row;
    logic [MACRO_ADDR_W-1:0] raddr_macro;
    logic [MACRO_ADDR_W-1:0] waddr_macro;
    logic [  TILE_WIDTH-1:0] wdata_tile;
    logic [        ROWS-1:0] row_ren;
    logic [        ROWS-1:0] row_wen;

    // UNUSEDSIGNAL is waived, because the top columns of the last macro are
    // never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  TILE_WIDTH-1:0] rdata_tile [ROW_SLOTS];
    /* verilator lint_on UNUSEDSIGNAL */

    assign raddr_full  = FULL_ADDR_W'(raddr);
    assign waddr_full  = FULL_ADDR_W'(waddr);
    assign raddr_row   = raddr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
    assign waddr_row   = waddr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
    assign raddr_macro = raddr_full[MACRO_ADDR_W-1:0];
    assign waddr_macro = waddr_full[MACRO_ADDR_W-1:0];
    assign wdata_tile  = TILE_WIDTH'(wdata);

    // The write mask is tied to all ones, so every write replaces the whole
    // word of each macro.
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_ren[row] = ren && (raddr_row == ROW_W'(row));
      assign row_wen[row] = wen && (waddr_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_col
        localparam int LSB = column * MACRO_WIDTH;

        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_ren[row]),
            .raddr_in (raddr_macro),
            .rdata_out(rdata_tile[row][LSB+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (row_wen[row]),
            .waddr_in (waddr_macro),
            .wdata_in (wdata_tile[LSB+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    // --------------------------------------------------------------------------
    // Row select
    // --------------------------------------------------------------------------

    // rdata is the macro output of the row read last, so it is defined only
    // in the cycle after a read and is not held.
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] read_row_q;

      // Empty row slots read zero
      for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_row_empty
        assign rdata_tile[row] = '0;
      end

      always_ff @(posedge clk) begin
        if (ren) begin
          read_row_q <= raddr_row;
        end
      end

      assign rdata = rdata_tile[read_row_q][WIDTH-1:0];

    end else begin : g_single_row
      assign rdata = rdata_tile[0][WIDTH-1:0];
    end
  end

endmodule
