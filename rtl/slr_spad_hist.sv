// ============================================================================
// slr_spad_hist.sv : histogram banks of one beam, event update and readout
// ============================================================================

module slr_spad_hist
  import slr_spad_pkg::*;
#(
    parameter int BEAM = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  spad_bin_event_t        frame_hist_event,
    input  spad_word_cmd_t         read_hist_rd_cmd,
    input  spad_word_cmd_t         read_hist_clr_cmd,
    input  logic                   read_hist_init_clear,
    input  logic [WORD_ADDR_W-1:0] read_hist_init_word,
    output logic [     WORD_W-1:0] hist_read_data
);

  localparam int BANKS = 2;

  typedef logic [WORD_BINS-1:0][COUNT_W-1:0] word_counts_t;

  localparam logic [COUNT_W-1:0] COUNT_FULL = '1;

  // The read path has one bank stage and one output stage
  localparam int READ_STAGES = 2;

  if (HIST_READ_LATENCY != READ_STAGES) begin : g_latency_mismatch
    $error("slr_spad_hist: read path of %0d cycles, HIST_READ_LATENCY is %0d", READ_STAGES,
           HIST_READ_LATENCY);
  end

  // --------------------------------------------------------------------------
  // Bank ports
  // --------------------------------------------------------------------------

  logic         [BANKS-1:0]                  bank_ren;
  logic         [BANKS-1:0][WORD_ADDR_W-1:0] bank_raddr;
  word_counts_t [BANKS-1:0]                  bank_rdata;
  logic         [BANKS-1:0]                  bank_wen;
  logic         [BANKS-1:0][WORD_ADDR_W-1:0] bank_waddr;
  word_counts_t [BANKS-1:0]                  bank_wdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    slr_ram_1r1w #(
        .WORDS(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .ren  (bank_ren[bank]),
        .raddr(bank_raddr[bank]),
        .rdata(bank_rdata[bank]),
        .wen  (bank_wen[bank]),
        .waddr(bank_waddr[bank]),
        .wdata(bank_wdata[bank])
    );
  end

  // --------------------------------------------------------------------------
  // Readout commands of this beam
  // --------------------------------------------------------------------------

  logic out_read;
  logic out_clear;

  assign out_read  = read_hist_rd_cmd.valid && (read_hist_rd_cmd.beam == BEAM_W'(BEAM));
  assign out_clear = read_hist_clr_cmd.valid && (read_hist_clr_cmd.beam == BEAM_W'(BEAM));

  // --------------------------------------------------------------------------
  // Stage 0: event, bank read and forwarding match
  // --------------------------------------------------------------------------

  logic                   rmw_valid_s1;
  logic                   rmw_bank_s1;
  logic [WORD_ADDR_W-1:0] rmw_word_s1;
  logic [     LANE_W-1:0] rmw_lane_s1;
  logic                   rmw_valid_s2;
  logic                   rmw_bank_s2;
  logic [WORD_ADDR_W-1:0] rmw_word_s2;
  word_counts_t           rmw_data_s2;
  word_counts_t           rmw_data_s3;
  logic                   event_match_s1;
  logic                   event_match_s2;
  logic                   forward_s2_s1;
  logic                   forward_s3_s1;

  // The event's word is compared here with the two updates ahead of it, so
  // that stage 1 selects its old word from flops only.
  assign event_match_s1 = rmw_valid_s1 && (rmw_bank_s1 == frame_hist_event.bank)
      && (rmw_word_s1 == frame_hist_event.word);
  assign event_match_s2 = rmw_valid_s2 && (rmw_bank_s2 == frame_hist_event.bank)
      && (rmw_word_s2 == frame_hist_event.word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_s1  <= 1'b0;
      rmw_bank_s1   <= 1'b0;
      forward_s2_s1 <= 1'b0;
      forward_s3_s1 <= 1'b0;
    end else begin
      rmw_valid_s1 <= frame_hist_event.valid;
      if (frame_hist_event.valid) begin
        rmw_bank_s1   <= frame_hist_event.bank;
        forward_s2_s1 <= event_match_s1;
        forward_s3_s1 <= event_match_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_hist_event.valid) begin
      rmw_word_s1 <= frame_hist_event.word;
      rmw_lane_s1 <= frame_hist_event.lane;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: old word and increment
  // --------------------------------------------------------------------------

  // The update one ahead is being written in this cycle and the one two ahead
  // was written in the last cycle, so neither is in the word read from the
  // bank. The newer of the two wins.
  word_counts_t rmw_old_s1;
  word_counts_t rmw_new_s1;

  always_comb begin
    if (forward_s2_s1) begin
      rmw_old_s1 = rmw_data_s2;
    end else if (forward_s3_s1) begin
      rmw_old_s1 = rmw_data_s3;
    end else begin
      rmw_old_s1 = bank_rdata[rmw_bank_s1];
    end
  end

  // Saturating count of the event's lane
  always_comb begin
    for (int lane = 0; lane < WORD_BINS; lane++) begin
      if (rmw_lane_s1 == LANE_W'(lane) && rmw_old_s1[lane] != COUNT_FULL) begin
        rmw_new_s1[lane] = rmw_old_s1[lane] + 1'b1;
      end else begin
        rmw_new_s1[lane] = rmw_old_s1[lane];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: bank write
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_s2 <= 1'b0;
      rmw_bank_s2  <= 1'b0;
    end else begin
      rmw_valid_s2 <= rmw_valid_s1;
      if (rmw_valid_s1) begin
        rmw_bank_s2 <= rmw_bank_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rmw_valid_s1) begin
      rmw_word_s2 <= rmw_word_s1;
      rmw_data_s2 <= rmw_new_s1;
    end
  end

  // Word written in the last cycle, for the forwarding of stage 1
  always_ff @(posedge clk) begin
    if (rmw_valid_s2) begin
      rmw_data_s3 <= rmw_data_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Bank port select
  // --------------------------------------------------------------------------

  // The readout only uses the bank that is not accumulating, so the event
  // update and the readout never meet on one port. The event update takes
  // the port if they do.
  logic [BANKS-1:0] rmw_read;
  logic [BANKS-1:0] rmw_write;
  logic [BANKS-1:0] out_read_bank;
  logic [BANKS-1:0] out_clear_bank;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_port
    assign rmw_read[bank]       = frame_hist_event.valid && (frame_hist_event.bank == 1'(bank));
    assign rmw_write[bank]      = rmw_valid_s2 && (rmw_bank_s2 == 1'(bank));
    assign out_read_bank[bank]  = out_read && (read_hist_rd_cmd.bank == 1'(bank));
    assign out_clear_bank[bank] = out_clear && (read_hist_clr_cmd.bank == 1'(bank));

    assign bank_ren[bank] = rmw_read[bank] || out_read_bank[bank];
    assign bank_raddr[bank] = rmw_read[bank] ? frame_hist_event.word : read_hist_rd_cmd.word;

    assign bank_wen[bank] = rmw_write[bank] || out_clear_bank[bank] || read_hist_init_clear;
    assign bank_wdata[bank] = rmw_write[bank] ? rmw_data_s2 : '0;

    always_comb begin
      if (rmw_write[bank]) begin
        bank_waddr[bank] = rmw_word_s2;
      end else if (out_clear_bank[bank]) begin
        bank_waddr[bank] = read_hist_clr_cmd.word;
      end else begin
        bank_waddr[bank] = read_hist_init_word;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  logic         out_valid_s1;
  logic         out_bank_s1;
  word_counts_t out_data_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s1 <= 1'b0;
      out_bank_s1  <= 1'b0;
    end else begin
      out_valid_s1 <= out_read;
      if (out_read) begin
        out_bank_s1 <= read_hist_rd_cmd.bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_s1) begin
      out_data_s2 <= bank_rdata[out_bank_s1];
    end
  end

  assign hist_read_data = out_data_s2;

endmodule
