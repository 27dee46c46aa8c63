// ============================================================================
// slr_bottom_start.sv : start bin and start lane of the bottom search
// ============================================================================

module slr_bottom_start
  import slr_pkg::*;
  import slr_bottom_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           line_start_gate,
    input  logic signed [SHIFT_BINS_W-1:0] regs_start_shift,
    input  logic        [     BLANK_W-1:0] regs_start_blank,
    input  surf_start_t [   NUM_LANES-1:0] surf_start_event,
    input  logic                           line_start_event_valid,
    input  logic        [ GATE_BEAT_W-1:0] line_start_event_beat,
    output logic                           start_found,
    output logic        [  LANE_IDX_W-1:0] start_lane,
    output logic        [  GATE_BIN_W-1:0] start_bin,
    output logic        [    REGION_W-1:0] start_region
);

  localparam int unsigned LIMIT_W = GATE_BIN_W + 1;
  localparam int unsigned START_SUM_W = GATE_BIN_W + 2;
  localparam logic [LIMIT_W-1:0] LIMIT_LAST = LIMIT_W'(GATE_SAMPLES - 1);
  localparam logic [GATE_BEAT_W-1:0] LAST_BEAT = GATE_BEAT_W'(GATE_BEATS - 1);
  localparam logic signed [START_SUM_W-1:0] SUM_LAST = START_SUM_W'(GATE_SAMPLES - 1);

  logic                                          green_seen_q;
  logic        [ GATE_BIN_W-1:0]                 green_bin_q;
  logic        [ GATE_BIN_W-1:0]                 green_decision_q;
  logic                                          found_q;
  logic        [ LANE_IDX_W-1:0]                 lane_q;
  logic        [ GATE_BIN_W-1:0]                 bin_q;
  logic        [   REGION_W-1:0]                 region_q;

  logic        [  NUM_LANES-1:0]                 pulse;
  logic        [  NUM_LANES-1:0][GATE_BIN_W-1:0] pulse_bin;
  logic        [  NUM_LANES-1:0][GATE_BIN_W-1:0] pulse_decision;
  logic                                          green_seen;
  logic        [ GATE_BIN_W-1:0]                 green_bin;
  logic        [ GATE_BIN_W-1:0]                 green_decision;
  logic        [    LIMIT_W-1:0]                 green_wait_end;
  logic        [GATE_BEAT_W-1:0]                 green_limit_beat;
  logic signed [START_SUM_W-1:0]                 nir_sum;
  logic        [ GATE_BIN_W-1:0]                 nir_start;
  logic                                          take_nir;
  logic                                          take_green;

  // --------------------------------------------------------------------------
  // Start rule
  // --------------------------------------------------------------------------

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      pulse[lane]          = surf_start_event[lane].valid;
      pulse_bin[lane]      = GATE_BIN_W'(surf_start_event[lane].bin);
      pulse_decision[lane] = GATE_BIN_W'(surf_start_event[lane].decision_bin);
    end

    green_seen = green_seen_q || pulse[LANE_GREEN];
    green_bin = pulse[LANE_GREEN] ? pulse_bin[LANE_GREEN] : green_bin_q;
    green_decision = pulse[LANE_GREEN] ? pulse_decision[LANE_GREEN] : green_decision_q;

    // NIR decisions up to 16 bins after the green one still take the NIR
    // lane, so the green start waits until those pulses are in.
    green_wait_end = LIMIT_W'(green_decision) + LIMIT_W'(NIR_WAIT_BINS);
    green_limit_beat = (green_wait_end > LIMIT_LAST) ? LAST_BEAT
                                                     : green_wait_end[GATE_BIN_W-1:SLOT_W];

    take_nir = pulse[LANE_NIR]
               && (!green_seen || LIMIT_W'(pulse_decision[LANE_NIR]) <= green_wait_end);
    take_green = !take_nir && green_seen && line_start_event_valid
                 && line_start_event_beat >= green_limit_beat;

    // NIR surface moved into the green lane
    nir_sum = signed'(START_SUM_W'(pulse_bin[LANE_NIR])) + START_SUM_W'(regs_start_shift);
    if (nir_sum < 0) begin
      nir_start = '0;
    end else if (nir_sum > SUM_LAST) begin
      nir_start = GATE_BIN_W'(SUM_LAST);
    end else begin
      nir_start = GATE_BIN_W'(nir_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      green_seen_q <= 1'b0;
      found_q      <= 1'b0;
    end else if (line_start_gate) begin
      green_seen_q <= 1'b0;
      found_q      <= 1'b0;
    end else begin
      green_seen_q <= green_seen;
      found_q      <= found_q || take_nir || take_green;
    end
  end

  always_ff @(posedge clk) begin
    if (pulse[LANE_GREEN]) begin
      green_bin_q      <= pulse_bin[LANE_GREEN];
      green_decision_q <= pulse_decision[LANE_GREEN];
    end
  end

  always_ff @(posedge clk) begin
    if (!found_q && take_nir) begin
      lane_q <= LANE_IDX_W'(LANE_NIR);
      bin_q  <= nir_start;
    end else if (!found_q && take_green) begin
      lane_q <= LANE_IDX_W'(LANE_GREEN);
      bin_q  <= green_bin;
    end
  end

  // First candidate bin, one cycle after the start bin
  always_ff @(posedge clk) begin
    if (found_q) begin
      region_q <= REGION_W'(bin_q) + REGION_W'(regs_start_blank) + 1'b1;
    end
  end

  assign start_found  = found_q;
  assign start_lane   = lane_q;
  assign start_bin    = bin_q;
  assign start_region = region_q;

endmodule
