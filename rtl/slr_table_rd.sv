// ============================================================================
// slr_table_rd.sv : streaming reader of a double-buffered interpolated table
// ============================================================================

module slr_table_rd #(
    parameter  int BIN_W   = 12,
    localparam int BEAT_W  = BIN_W - 2,
    localparam int LANES   = 4,
    localparam int ENTRY_W = 16,
    // Read by consumers only
    /* verilator lint_off UNUSEDPARAM */
    localparam int LATENCY = 5
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           bank_active,
    // Stream, active bank
    input  logic                           stream_start,
    input  logic [ BIN_W-1:0]              stream_origin,
    input  logic [       1:0]              stream_step_log2,
    input  logic [BEAT_W-1:0]              stream_first_beat,
    input  logic                           stream_stop,
    output logic                           stream_valid,
    output logic [ LANES-1:0][ENTRY_W-1:0] stream_value,
    // Software, inactive bank
    input  logic                           sw_req,
    input  logic                           sw_we,
    input  logic [       8:0]              sw_addr,
    input  logic [      31:0]              sw_wdata,
    output logic                           sw_ack,
    output logic [      31:0]              sw_rdata
);

  // ----------------------------------------------------------------------------
  // Table geometry
  // ----------------------------------------------------------------------------

  localparam int ENTRIES = 1024;
  localparam int ENTRY_INDEX_W = $clog2(ENTRIES);
  localparam int WORD_ENTRIES = 4;
  localparam int WORDS = ENTRIES / WORD_ENTRIES;
  localparam int WORD_W = WORD_ENTRIES * ENTRY_W;
  localparam int WORD_ADDR_W = $clog2(WORDS);
  localparam int SW_DATA_W = 32;
  // One bit above the table index, so that the end clamp works for every BIN_W.
  localparam int INDEX_W = (BIN_W > ENTRY_INDEX_W) ? BIN_W : ENTRY_INDEX_W + 1;
  localparam int STEP_MAX_LOG2 = 3;
  localparam int FRACTION_W = STEP_MAX_LOG2;
  localparam int WINDOW_ENTRIES = 2 * WORD_ENTRIES;
  localparam int OFFSET_W = $clog2(WINDOW_ENTRIES);
  localparam int PRODUCT_W = ENTRY_W + 1 + FRACTION_W + 1;

  localparam logic [INDEX_W-1:0] INDEX_LAST = INDEX_W'(ENTRIES - 1);
  localparam logic [WORD_ADDR_W-1:0] WORD_LAST = WORD_ADDR_W'(WORDS - 1);

  typedef struct packed {
    logic [OFFSET_W-1:0]   offset0;
    logic [OFFSET_W-1:0]   offset1;
    logic [FRACTION_W-1:0] fraction;
  } lane_select_t;

  typedef struct packed {
    logic [ENTRY_W-1:0]      entry0;
    logic signed [ENTRY_W:0] delta;
    logic [FRACTION_W-1:0]   fraction;
  } lane_interpolation_t;

  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_PRIME,
    STREAM_RUN
  } stream_state_e;

  typedef enum logic [1:0] {
    SW_IDLE,
    SW_MERGE,
    SW_ACK
  } sw_state_e;

  // ----------------------------------------------------------------------------
  // Declarations
  // ----------------------------------------------------------------------------

  stream_state_e                                        stream_state_q;
  logic                [        BIN_W-1:0]              origin_q;
  logic                [              1:0]              step_log2_q;
  logic                [       BEAT_W-1:0]              beat_q;
  logic                                                 first_beat_q;
  logic                [  WORD_ADDR_W-1:0]              base_word_previous_q;
  logic                                                 stream_flush;
  logic                                                 valid_s1;

  logic                [      INDEX_W-1:0]              distance_s1          [LANES];
  logic                [      INDEX_W-1:0]              index_s1             [LANES];
  logic                [ENTRY_INDEX_W-1:0]              entry0_s1            [LANES];
  logic                [ENTRY_INDEX_W-1:0]              entry1_s1            [LANES];
  logic                [  WORD_ADDR_W-1:0]              base_word_s1;
  logic                [   FRACTION_W-1:0]              fraction_mask_s1;
  lane_select_t        [        LANES-1:0]              select_s1;

  logic                                                 stream_ram_read;
  logic                [  WORD_ADDR_W-1:0]              stream_ram_addr;
  logic                [       WORD_W-1:0]              stream_ram_rdata;
  logic                [       WORD_W-1:0]              window_low_s2;

  logic                                                 valid_s2;
  logic                [              1:0]              step_log2_s2;
  lane_select_t        [        LANES-1:0]              select_s2;
  logic                [     2*WORD_W-1:0]              window_s2;
  lane_interpolation_t [        LANES-1:0]              interpolation_s2;

  logic                                                 valid_s3;
  logic                [              1:0]              step_log2_s3;
  lane_interpolation_t [        LANES-1:0]              interpolation_s3;
  logic                [        LANES-1:0][ENTRY_W-1:0] value_s3;

  logic                                                 valid_s4;
  logic                [        LANES-1:0][ENTRY_W-1:0] value_s4;

  sw_state_e                                            sw_state_q;
  logic                                                 sw_ram_ce;
  logic                                                 sw_ram_we;
  logic                [  WORD_ADDR_W-1:0]              sw_ram_addr;
  logic                [       WORD_W-1:0]              sw_ram_wdata;
  logic                [       WORD_W-1:0]              sw_ram_rdata;
  logic                [    SW_DATA_W-1:0]              sw_rdata_q;
  logic                                                 sw_ack_q;

  logic                [              1:0]              bank_ce;
  logic                [              1:0]              bank_we;
  logic                [  WORD_ADDR_W-1:0]              bank_addr            [    2];
  logic                [       WORD_W-1:0]              bank_rdata           [    2];

  // ----------------------------------------------------------------------------
  // Stream control
  // ----------------------------------------------------------------------------

  // A start wins over a stop in the same cycle, and both flush every beat in
  // flight.
  assign stream_flush = stream_start || stream_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_state_q <= STREAM_IDLE;
    end else if (stream_start) begin
      stream_state_q <= STREAM_PRIME;
    end else if (stream_stop) begin
      stream_state_q <= STREAM_IDLE;
    end else if (stream_state_q == STREAM_PRIME) begin
      stream_state_q <= STREAM_RUN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      origin_q    <= '0;
      step_log2_q <= '0;
    end else if (stream_start) begin
      origin_q    <= stream_origin;
      step_log2_q <= stream_step_log2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= '0;
      first_beat_q <= 1'b0;
    end else if (stream_start) begin
      beat_q       <= stream_first_beat;
      first_beat_q <= 1'b1;
    end else if (valid_s1) begin
      first_beat_q <= 1'b0;
      // The last beat repeats, because the base word must never move back.
      if (beat_q != '1) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_word_previous_q <= '0;
    end else if (valid_s1) begin
      base_word_previous_q <= base_word_s1;
    end
  end

  assign valid_s1 = (stream_state_q == STREAM_RUN);

  // ----------------------------------------------------------------------------
  // Stage 1: entry indices and word fetch
  // ----------------------------------------------------------------------------

  assign fraction_mask_s1 = ~({FRACTION_W{1'b1}} << step_log2_q);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_s1
    logic [BIN_W:0] difference;

    assign difference = {1'b0, beat_q, 2'(lane)} - {1'b0, origin_q};
    assign distance_s1[lane] = difference[BIN_W] ? '0 : INDEX_W'(difference[BIN_W-1:0]);
    assign index_s1[lane] = distance_s1[lane] >> step_log2_q;

    // Clamp at the table end
    assign entry0_s1[lane] = (index_s1[lane] > INDEX_LAST) ? '1 : index_s1[lane][ENTRY_INDEX_W-1:0];
    assign entry1_s1[lane] =
        (index_s1[lane] >= INDEX_LAST) ? '1 : index_s1[lane][ENTRY_INDEX_W-1:0] + 1'b1;

    assign select_s1[lane].offset0 = entry0_s1[lane][OFFSET_W-1:0] - {base_word_s1[0], 2'b00};
    assign select_s1[lane].offset1 = entry1_s1[lane][OFFSET_W-1:0] - {base_word_s1[0], 2'b00};
    assign select_s1[lane].fraction = distance_s1[lane][FRACTION_W-1:0] & fraction_mask_s1;
  end

  // A beat needs at most five entries from its first bin's entry on, so it
  // always lies within the base word and the word above it.
  assign base_word_s1 = entry0_s1[0][ENTRY_INDEX_W-1:2];

  // The prime cycle fetches the first beat's low word. Later fetches read
  // the word above the base, only when the base moves on, which it does by at
  // most one word a beat.
  always_comb begin
    stream_ram_read = 1'b0;
    stream_ram_addr = base_word_s1;
    if (stream_state_q == STREAM_PRIME) begin
      stream_ram_read = 1'b1;
    end else if (valid_s1 && (first_beat_q || base_word_s1 != base_word_previous_q)) begin
      stream_ram_read = 1'b1;
      stream_ram_addr = (base_word_s1 == WORD_LAST) ? WORD_LAST : base_word_s1 + 1'b1;
    end
  end

  // Window low word
  always_ff @(posedge clk) begin
    if (valid_s1 && stream_ram_read) begin
      window_low_s2 <= stream_ram_rdata;
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 2: entry select and difference
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !stream_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      select_s2    <= select_s1;
      step_log2_s2 <= step_log2_q;
    end
  end

  // The high word stays on the RAM output, which holds between reads.
  assign window_s2 = {stream_ram_rdata, window_low_s2};

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_s2
    logic [ENTRY_W-1:0] entry0;
    logic [ENTRY_W-1:0] entry1;

    assign entry0 = window_s2[select_s2[lane].offset0*ENTRY_W+:ENTRY_W];
    assign entry1 = window_s2[select_s2[lane].offset1*ENTRY_W+:ENTRY_W];

    assign interpolation_s2[lane].entry0   = entry0;
    assign interpolation_s2[lane].delta    = $signed({1'b0, entry1}) - $signed({1'b0, entry0});
    assign interpolation_s2[lane].fraction = select_s2[lane].fraction;
  end

  // ----------------------------------------------------------------------------
  // Stage 3: interpolation
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 && !stream_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      interpolation_s3 <= interpolation_s2;
      step_log2_s3     <= step_log2_s2;
    end
  end

  // The result lies between the two entries, so the sum fits in ENTRY_W bits.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_s3
    lane_interpolation_t                 term;
    logic signed         [PRODUCT_W-1:0] product;
    logic                [  ENTRY_W-1:0] scaled;

    assign term           = interpolation_s3[lane];
    assign product        = term.delta * $signed({1'b0, term.fraction});
    assign scaled         = ENTRY_W'(product >>> step_log2_s3);
    assign value_s3[lane] = term.entry0 + scaled;
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && !stream_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      value_s4 <= value_s3;
    end
  end

  assign stream_valid = valid_s4;
  assign stream_value = value_s4;

  // ----------------------------------------------------------------------------
  // Software port
  // ----------------------------------------------------------------------------

  // Every access reads the word first, and a write stores the merged word
  // back in the next cycle, because the macros have no write mask.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_state_q <= SW_IDLE;
    end else begin
      case (sw_state_q)
        SW_IDLE: begin
          if (sw_req) begin
            sw_state_q <= SW_MERGE;
          end
        end
        SW_MERGE: begin
          sw_state_q <= SW_ACK;
        end
        default: begin
          sw_state_q <= SW_IDLE;
        end
      endcase
    end
  end

  assign sw_ram_we = (sw_state_q == SW_MERGE) && sw_we;
  assign sw_ram_ce = (sw_state_q == SW_IDLE && sw_req) || sw_ram_we;
  assign sw_ram_addr = sw_addr[8:1];
  assign sw_ram_wdata = sw_addr[0] ? {sw_wdata, sw_ram_rdata[SW_DATA_W-1:0]}
                                   : {sw_ram_rdata[WORD_W-1:SW_DATA_W], sw_wdata};

  always_ff @(posedge clk) begin
    if (sw_state_q == SW_MERGE) begin
      sw_rdata_q <= sw_addr[0] ? sw_ram_rdata[WORD_W-1:SW_DATA_W] : sw_ram_rdata[SW_DATA_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_ack_q <= 1'b0;
    end else begin
      sw_ack_q <= (sw_state_q == SW_MERGE);
    end
  end

  assign sw_ack   = sw_ack_q;
  assign sw_rdata = sw_rdata_q;

  // ----------------------------------------------------------------------------
  // Banks
  // ----------------------------------------------------------------------------

  // Stream owns active bank
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic stream_owns;

    assign stream_owns     = (bank_active == 1'(bank));
    assign bank_ce[bank]   = stream_owns ? stream_ram_read : sw_ram_ce;
    assign bank_we[bank]   = !stream_owns && sw_ram_we;
    assign bank_addr[bank] = stream_owns ? stream_ram_addr : sw_ram_addr;

    slr_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_ce[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(sw_ram_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  assign stream_ram_rdata = bank_rdata[bank_active];
  assign sw_ram_rdata     = bank_rdata[!bank_active];

endmodule
