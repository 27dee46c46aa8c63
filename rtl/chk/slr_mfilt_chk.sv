// ============================================================================
// slr_mfilt_chk.sv : bound assertions for slr_mfilt
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */

module slr_mfilt_chk
  import slr_pkg::*;
#(
    localparam int unsigned LOOKAHEAD_BEATS = 3,
    localparam int unsigned STAGES          = 6,
    localparam int unsigned LATENCY         = LOOKAHEAD_BEATS + 1 + STAGES
) (
    input logic                           clk,
    input logic                           rst_n,
    // Only some fields of the settings and beats are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input proc_set_t                      regs_mfilt_settings,
    input logic                           gain_mfilt_valid,
    input lane_beat_t                     gain_mfilt_beat,
    input logic                           mfilt_surf_valid,
    input filt_beat_t                     mfilt_surf_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input lane_desc_t                     mfilt_surf_desc,
    input logic       [LOOKAHEAD_BEATS:0] lookahead_valid_q,
    input logic       [         STAGES:1] stage_valid_q
);

  localparam int unsigned COUNT_W_GATE = GATE_BEAT_W + 1;
  localparam int unsigned STREAMS = 2;

  // --------------------------------------------------------------------------
  // Checker state
  // --------------------------------------------------------------------------

  logic [                        STREAMS-1:0] stream_valid;
  logic [                        STREAMS-1:0] stream_first;
  logic [                        STREAMS-1:0] stream_last;
  logic [              $clog2(LATENCY+1)-1:0] since_reset_q;
  logic [NUM_LANES*(TAPS*COEF_W+SHIFT_W)-1:0] used_settings_q;
  logic                                       unit_busy;
  logic                                       settled;
  logic [NUM_LANES*(TAPS*COEF_W+SHIFT_W)-1:0] used_settings;

  assign stream_valid = {mfilt_surf_valid, gain_mfilt_valid};
  assign stream_first = {mfilt_surf_beat.first, gain_mfilt_beat.first};
  assign stream_last = {mfilt_surf_beat.last, gain_mfilt_beat.last};
  assign used_settings = {regs_mfilt_settings.coef, regs_mfilt_settings.filt_shift};

  assign unit_busy = gain_mfilt_valid || |lookahead_valid_q || |stage_valid_q;

  always_ff @(posedge clk) begin
    used_settings_q <= used_settings;
  end

  // Latency checks look back LATENCY cycles, so they wait that long after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (!settled) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  assign settled = (since_reset_q == $bits(since_reset_q)'(LATENCY));

  // --------------------------------------------------------------------------
  // Beat streams
  // --------------------------------------------------------------------------

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    logic [COUNT_W_GATE-1:0] beats_q;
    logic                    in_gate_q;
    logic [COUNT_W_GATE-1:0] beat_index;

    assign beat_index = stream_first[stream] ? '0 : beats_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beats_q   <= '0;
        in_gate_q <= 1'b0;
      end else if (stream_valid[stream]) begin
        beats_q   <= beat_index + 1'b1;
        in_gate_q <= !stream_last[stream];
      end
    end

    a_first_outside_gate :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[stream] && stream_first[stream] |-> !in_gate_q)
    else $error("slr_mfilt: stream %0d first beat inside a gate", stream);

    a_beats_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n) in_gate_q |-> stream_valid[stream])
    else $error("slr_mfilt: stream %0d gap after beat %0d", stream, beats_q);

    a_beat_in_gate :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[stream] |-> stream_first[stream] || in_gate_q)
    else $error("slr_mfilt: stream %0d beat outside a gate", stream);

    a_last_at_gate_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[stream] |-> stream_last[stream] == (beat_index == COUNT_W_GATE'(GATE_BEATS - 1)))
    else
      $error(
          "slr_mfilt: stream %0d last flag %0b at beat %0d", stream, stream_last[stream], beat_index
      );
  end

  // --------------------------------------------------------------------------
  // Window, latency and descriptor
  // --------------------------------------------------------------------------

  // A first beat clears the older window bins, so the previous gate must
  // have left the window
  a_first_window_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_mfilt_valid && gain_mfilt_beat.first |-> lookahead_valid_q == '0)
  else $error("slr_mfilt: first beat while the previous gate is in the window");

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> mfilt_surf_valid == $past(
      gain_mfilt_valid, LATENCY
  ))
  else $error("slr_mfilt: output beat not %0d cycles after its input beat", LATENCY);

  a_first_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && mfilt_surf_valid |-> mfilt_surf_beat.first == $past(
      gain_mfilt_beat.first, LATENCY
  ))
  else $error("slr_mfilt: first flag moved in the pipeline");

  a_desc_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      mfilt_surf_desc
  ) |-> mfilt_surf_valid && mfilt_surf_beat.first)
  else $error("slr_mfilt: lane noise changed away from a first beat");

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  // The unit keeps the set of the cycle before a gate's first beat, so the
  // active copy must already hold the gate's set by then
  a_settings_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_busy |-> used_settings == used_settings_q)
  else $error("slr_mfilt: coefficients or shifts changed during a gate");

endmodule

bind slr_mfilt slr_mfilt_chk u_slr_mfilt_chk (.*);

/* verilator lint_on SYNCASYNCNET */
