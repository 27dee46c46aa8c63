// ============================================================================
// slr_spad_frame_bin.sv : gate test, binning and pre-gate count of one beam
// ============================================================================

module slr_spad_frame_bin
  import slr_spad_pkg::*;
#(
    localparam int unsigned BANKS = 2
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            frame_bin_valid_s2,
    input  logic            [    CODE_W-1:0]                frame_bin_code_s2,
    input  logic            [    CODE_W-1:0]                frame_bin_gate_start_s2,
    input  logic            [   SHIFT_W-1:0]                frame_bin_shift_s2,
    input  logic                                            frame_bin_bank_s2,
    input  logic            [NUM_BINS_W-1:0]                frame_bin_guard_s3,
    input  logic            [NUM_BINS_W-1:0]                frame_bin_num_bins_s3,
    input  logic            [     BANKS-1:0]                ctrl_bin_clear_s1,
    output spad_bin_event_t                                 bin_hist_event_s4,
    output logic                                            bin_frame_in_gate_s4,
    output logic                                            bin_frame_out_gate_s4,
    output logic            [     BANKS-1:0][PREGATE_W-1:0] bin_ctrl_pregate
);

  localparam int unsigned DIFF_W = CODE_W + 1;
  localparam int unsigned BIN_SUM_W = CODE_W + 2;

  // --------------------------------------------------------------------------
  // Offset from the gate and shift
  // --------------------------------------------------------------------------

  logic signed [DIFF_W-1:0] difference;
  logic signed [DIFF_W-1:0] shifted;
  logic signed [DIFF_W-1:0] shifted_s3;
  logic                     valid_s3;
  logic                     bank_s3;

  assign difference = $signed({1'b0, frame_bin_code_s2}) - $signed({1'b0, frame_bin_gate_start_s2});
  assign shifted = difference >>> frame_bin_shift_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= frame_bin_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_bin_valid_s2) begin
      shifted_s3 <= shifted;
      bank_s3    <= frame_bin_bank_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Gate test and stored bin
  // --------------------------------------------------------------------------

  logic signed [BIN_SUM_W-1:0] shifted_wide;
  logic signed [BIN_SUM_W-1:0] guard_wide;
  logic signed [BIN_SUM_W-1:0] num_bins_wide;
  logic signed [BIN_SUM_W-1:0] stored_bin;
  logic                        pregate;
  logic                        stored;

  assign shifted_wide  = BIN_SUM_W'(shifted_s3);
  assign guard_wide    = $signed(BIN_SUM_W'(frame_bin_guard_s3));
  assign num_bins_wide = $signed(BIN_SUM_W'(frame_bin_num_bins_s3));

  // The stored bin is below B + G exactly when the shifted offset is below B
  assign stored_bin    = shifted_wide + guard_wide;
  assign pregate       = stored_bin[BIN_SUM_W-1];
  assign stored        = !pregate && (shifted_wide < num_bins_wide);

  logic                   event_valid_s4;
  logic                   event_bank_s4;
  logic [WORD_ADDR_W-1:0] event_word_s4;
  logic [     LANE_W-1:0] event_lane_s4;
  logic                   in_gate_s4;
  logic                   out_gate_s4;
  logic                   pregate_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_s4 <= 1'b0;
      in_gate_s4     <= 1'b0;
      out_gate_s4    <= 1'b0;
      pregate_s4     <= 1'b0;
    end else begin
      event_valid_s4 <= valid_s3 && stored;
      in_gate_s4     <= valid_s3 && stored;
      out_gate_s4    <= valid_s3 && !stored;
      pregate_s4     <= valid_s3 && pregate;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      event_bank_s4 <= bank_s3;
      event_word_s4 <= stored_bin[BIN_W-1:LANE_W];
      event_lane_s4 <= stored_bin[LANE_W-1:0];
    end
  end

  assign bin_hist_event_s4.valid = event_valid_s4;
  assign bin_hist_event_s4.bank  = event_bank_s4;
  assign bin_hist_event_s4.word  = event_word_s4;
  assign bin_hist_event_s4.lane  = event_lane_s4;
  assign bin_frame_in_gate_s4    = in_gate_s4;
  assign bin_frame_out_gate_s4   = out_gate_s4;

  // --------------------------------------------------------------------------
  // Pre-gate counts
  // --------------------------------------------------------------------------

  // A bank is cleared when its histogram opens, long after the last pre-gate
  // event of its previous histogram
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_pregate
    logic [PREGATE_W-1:0] pregate_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pregate_q <= '0;
      end else if (ctrl_bin_clear_s1[bank]) begin
        pregate_q <= '0;
      end else if (pregate_s4 && (event_bank_s4 == 1'(bank)) && (pregate_q != '1)) begin
        pregate_q <= pregate_q + 1'b1;
      end
    end

    assign bin_ctrl_pregate[bank] = pregate_q;
  end

endmodule
