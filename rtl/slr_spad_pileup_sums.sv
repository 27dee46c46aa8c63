// ============================================================================
// slr_spad_pileup_sums.sv : armed-shot sums of four bins per cycle
// ============================================================================

module slr_spad_pileup_sums
  import slr_spad_pkg::*;
#(
    localparam int ACC_W   = COUNT_W + $clog2(BINS_MAX + 1),
    localparam int ARMED_W = ACC_W + 3,
    localparam int LATENCY = 5
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic                              in_header,
    input  logic                              in_word,
    input  logic [WORD_BINS-1:0][COUNT_W-1:0] in_counts,
    input  logic                              in_dead,
    input  logic                              in_first,
    input  logic [   DEAD_W-1:0]              in_dead_bins,
    input  logic [  SHOTS_W-1:0]              in_shots,
    input  logic [PREGATE_W-1:0]              in_pregate,
    output logic [WORD_BINS-1:0][ARMED_W-1:0] out_armed,
    output logic [WORD_BINS-1:0][COUNT_W-1:0] out_counts
);

  // verilog_format: off
  // The delay line holds the last 256 raw counts of the beam, or the whole
  // bank where that is smaller.
  localparam int DELAY_WORDS = (BANK_WORDS < 64) ? BANK_WORDS : 64;
  localparam int TAP_W       = DEAD_W - LANE_W + 1;
  localparam int DIFF_W      = COUNT_W + 1;
  localparam int DELTA_W     = COUNT_W + 3;
  localparam int OFFSET_W    = COUNT_W + 5;
  // verilog_format: on

  typedef logic [WORD_BINS-1:0][COUNT_W-1:0] word_t;

  typedef struct packed {
    logic header;
    logic word;
  } kind_t;

  logic  [LATENCY-2:0] valid_q;
  kind_t               kind_q  [1:3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-3:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      kind_q[1] <= '{header: in_header, word: in_word};
    end
  end

  for (genvar s = 2; s <= 3; s++) begin : g_kind
    always_ff @(posedge clk) begin
      if (valid_q[s-2]) begin
        kind_q[s] <= kind_q[s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Delay line of the beam
  // --------------------------------------------------------------------------

  word_t [DELAY_WORDS-1:0] line_q;
  logic  [DELAY_WORDS-1:0] line_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else if (in_valid && in_header) begin
      line_valid_q <= '0;
    end else if (in_valid && in_word) begin
      line_valid_q <= {line_valid_q[DELAY_WORDS-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_word) begin
      line_q <= {line_q[DELAY_WORDS-2:0], in_counts};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: counts leaving the window
  // --------------------------------------------------------------------------

  // With d = 4q + r, the four bins that leave the window at word w are the
  // top r lanes of word w - q - 1 and the low 4 - r lanes of word w - q. Tap
  // 0 is the word itself, tap k the word k places back.
  logic  [    TAP_W-1:0] tap_near;
  logic  [   WORD_W-1:0] near_word;
  logic  [3*COUNT_W-1:0] far_word;
  logic  [   WORD_W-1:0] leaving_word;
  word_t                 leaving;
  logic  [   LANE_W-1:0] rotation;

  assign tap_near = TAP_W'(in_dead_bins[DEAD_W-1:LANE_W]);
  assign rotation = in_dead_bins[LANE_W-1:0];

  always_comb begin
    near_word = '0;
    far_word  = '0;
    if (tap_near == '0) begin
      near_word = in_counts;
    end
    for (int k = 1; k <= DELAY_WORDS; k++) begin
      if (line_valid_q[k-1] && tap_near == TAP_W'(k)) begin
        near_word = line_q[k-1];
      end
      if (line_valid_q[k-1] && tap_near == TAP_W'(k - 1)) begin
        far_word = line_q[k-1][WORD_BINS-1:1];
      end
    end
  end

  always_comb begin
    case (rotation)
      2'd0: leaving_word = near_word;
      2'd1: leaving_word = {near_word[3*COUNT_W-1:0], far_word[3*COUNT_W-1:2*COUNT_W]};
      2'd2: leaving_word = {near_word[2*COUNT_W-1:0], far_word[3*COUNT_W-1:COUNT_W]};
      2'd3: leaving_word = {near_word[COUNT_W-1:0], far_word};
    endcase
  end

  assign leaving = in_dead ? word_t'(leaving_word) : '0;

  word_t                 counts_q1;
  word_t                 leaving_q1;
  logic  [  SHOTS_W-1:0] shots_q1;
  logic  [PREGATE_W-1:0] start_q1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      counts_q1  <= in_counts;
      leaving_q1 <= leaving;
      shots_q1   <= in_shots;
      start_q1   <= in_first ? in_pregate : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: entering minus leaving, per lane
  // --------------------------------------------------------------------------

  logic  [WORD_BINS-1:0][DIFF_W-1:0] diff_q2;
  word_t                             counts_q2;
  word_t                             leaving_q2;
  logic  [  SHOTS_W-1:0]             shots_q2;
  logic  [PREGATE_W-1:0]             start_q2;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int l = 0; l < WORD_BINS; l++) begin
        diff_q2[l] <= $signed({1'b0, counts_q1[l]}) - $signed({1'b0, leaving_q1[l]});
      end
      counts_q2  <= counts_q1;
      leaving_q2 <= leaving_q1;
      shots_q2   <= shots_q1;
      start_q2   <= start_q1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: lane offsets within the word and the word's step
  // --------------------------------------------------------------------------

  // Lane l of the word is armed at 2N - 2R - offset[l], where R is the running
  // sum at the word's first bin, offset[l] = 2 (diff[0] + ... + diff[l-1]) -
  // leaving[l], and R grows by the sum of the four differences per word.
  logic        [WORD_BINS-1:0][OFFSET_W-1:0] offset;
  logic signed [ DELTA_W-1:0]                step;

  always_comb begin
    logic signed [DELTA_W-1:0] partial;
    partial = '0;
    for (int l = 0; l < WORD_BINS; l++) begin
      offset[l] = (OFFSET_W'(partial) <<< 1) - $signed(OFFSET_W'(leaving_q2[l]));
      partial   = partial + DELTA_W'($signed(diff_q2[l]));
    end
    step = partial;
  end

  logic        [WORD_BINS-1:0][OFFSET_W-1:0] offset_q3;
  logic signed [  DELTA_W-1:0]               step_q3;
  word_t                                     counts_q3;
  logic        [  SHOTS_W-1:0]               shots_q3;
  logic        [PREGATE_W-1:0]               start_q3;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      offset_q3 <= offset;
      step_q3   <= step;
      counts_q3 <= counts_q2;
      shots_q3  <= shots_q2;
      start_q3  <= start_q2;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: running sum of the beam
  // --------------------------------------------------------------------------

  // The running sum starts at the pre-gate count in first-photon mode and at
  // zero in dead-time mode, where it is the sum over the d bins before the
  // word. It never leaves 0 to 2^ACC_W - 1, so the wrapping add is exact.
  logic [ACC_W-1:0] running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
    end else if (valid_q[2] && kind_q[3].header) begin
      running_q <= ACC_W'(start_q3);
    end else if (valid_q[2] && kind_q[3].word) begin
      running_q <= running_q + ACC_W'(step_q3);
    end
  end

  logic signed [                ARMED_W-1:0] twice_shots;
  logic signed [                ARMED_W-1:0] twice_running;
  logic        [                ARMED_W-1:0] base_q4;
  logic        [WORD_BINS-1:0][OFFSET_W-1:0] offset_q4;
  word_t                                     counts_q4;

  assign twice_shots   = $signed(ARMED_W'({shots_q3, 1'b0}));
  assign twice_running = $signed(ARMED_W'({running_q, 1'b0}));

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      base_q4   <= twice_shots - twice_running;
      offset_q4 <= offset_q3;
      counts_q4 <= counts_q3;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: twice the armed shots per bin
  // --------------------------------------------------------------------------

  logic  [WORD_BINS-1:0][ARMED_W-1:0] armed_q5;
  word_t                              counts_q5;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int l = 0; l < WORD_BINS; l++) begin
        armed_q5[l] <= $signed(base_q4) - ARMED_W'($signed(offset_q4[l]));
      end
      counts_q5 <= counts_q4;
    end
  end

  // Output ports
  assign out_armed  = armed_q5;
  assign out_counts = counts_q5;

endmodule
