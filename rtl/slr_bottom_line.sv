// ============================================================================
// slr_bottom_line.sv : green lane delay line, start amplitude, decay stream
// ============================================================================

module slr_bottom_line
  import slr_pkg::*;
  import slr_bottom_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                mfilt_line_valid,
    input  logic                                mfilt_line_first,
    input  logic                                mfilt_line_last,
    input  logic [BEAT_SAMPLES-1:0][FILT_W-1:0] mfilt_line_sample,
    input  logic [BEAT_SAMPLES-1:0][GAIN_W-1:0] mfilt_line_gain,
    input  logic                                start_line_found,
    input  logic [  GATE_BIN_W-1:0]             start_line_bin,
    output logic                                line_start_event_valid,
    output logic [ GATE_BEAT_W-1:0]             line_start_event_beat,
    output logic                                line_table_start,
    output logic                                line_table_stop,
    output logic                                line_thr_valid,
    output logic [BEAT_SAMPLES-1:0][GAIN_W-1:0] line_thr_gain,
    output logic [BEAT_SAMPLES-1:0][ AMP_W-1:0] line_resid_amp,
    output logic                                line_resid_valid,
    output logic                                line_resid_first,
    output logic                                line_resid_last,
    output logic [ GATE_BEAT_W-1:0]             line_resid_beat,
    output logic [BEAT_SAMPLES-1:0][FILT_W-1:0] line_resid_sample
);

  localparam logic [GATE_CYCLE_W-1:0] GATE_CYCLE_MAX = '1;

  logic        [  LINE_BEATS-1:0]            valid_q;
  line_beat_t  [  LINE_BEATS-1:0]            beat_q;
  line_beat_t                                beat_in;
  logic        [GATE_CYCLE_W-1:0]            gate_cycle_q;
  logic        [ GATE_BEAT_W-1:0]            stream_beat;
  logic        [      SLOT_W-1:0]            start_slot;
  logic signed [      FILT_W-1:0]            start_sample;

  // One copy of the start amplitude per bin, so a bit of it drives the
  // multipliers of one bin only. dont_touch keeps the copies apart.
  (* dont_touch = "true" *)
  logic        [BEAT_SAMPLES-1:0][AMP_W-1:0] amp_q;

  // --------------------------------------------------------------------------
  // Line
  // --------------------------------------------------------------------------

  always_comb begin
    beat_in.first  = mfilt_line_first;
    beat_in.last   = mfilt_line_last;
    beat_in.sample = mfilt_line_sample;
    beat_in.gain   = mfilt_line_gain;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LINE_BEATS-2:0], mfilt_line_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (mfilt_line_valid) begin
      beat_q[0] <= beat_in;
    end
    for (int age = 2; age <= LINE_BEATS; age++) begin
      if (valid_q[age-2]) begin
        beat_q[age-1] <= beat_q[age-2];
      end
    end
  end

  // Cycles since the gate's first beat, so the beat of age a is beat
  // gate_cycle_q - a
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_cycle_q <= '0;
    end else if (mfilt_line_valid && mfilt_line_first) begin
      gate_cycle_q <= GATE_CYCLE_W'(1);
    end else if (gate_cycle_q != GATE_CYCLE_MAX) begin
      gate_cycle_q <= gate_cycle_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Taps
  // --------------------------------------------------------------------------

  assign line_start_event_valid = valid_q[EVENT_AGE-1];
  assign line_start_event_beat = GATE_BEAT_W'(gate_cycle_q - GATE_CYCLE_W'(EVENT_AGE));

  assign line_thr_valid = valid_q[THRESHOLD_AGE-1];
  assign line_thr_gain = beat_q[THRESHOLD_AGE-1].gain;

  assign line_resid_valid = valid_q[LINE_BEATS-1];
  assign line_resid_first = beat_q[LINE_BEATS-1].first;
  assign line_resid_last = beat_q[LINE_BEATS-1].last;
  assign line_resid_beat = GATE_BEAT_W'(gate_cycle_q - GATE_CYCLE_W'(LINE_BEATS));
  assign line_resid_sample = beat_q[LINE_BEATS-1].sample;

  // --------------------------------------------------------------------------
  // Start amplitude and decay stream
  // --------------------------------------------------------------------------

  // The stream starts when the start beat passes the stream tap, so the
  // first decay values meet it at the end of the line.
  assign stream_beat = GATE_BEAT_W'(gate_cycle_q - GATE_CYCLE_W'(STREAM_AGE));
  assign start_slot = start_line_bin[SLOT_W-1:0];
  assign start_sample = signed'(beat_q[STREAM_AGE-1].sample[start_slot]);

  assign line_table_start = valid_q[STREAM_AGE-1] && start_line_found
                            && stream_beat == start_line_bin[GATE_BIN_W-1:SLOT_W];
  assign line_table_stop = line_resid_valid && line_resid_last;

  always_ff @(posedge clk) begin
    if (line_table_start) begin
      for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
        amp_q[slot] <= (start_sample < 0) ? '0 : AMP_W'(start_sample);
      end
    end
  end

  assign line_resid_amp = amp_q;

endmodule
