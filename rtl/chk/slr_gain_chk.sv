// ============================================================================
// slr_gain_chk.sv : bound assertions for slr_gain
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */

module slr_gain_chk
  import slr_pkg::*;
#(
    localparam int unsigned LATENCY    = 8,
    localparam int unsigned GAIN_STAGE = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    // Only some fields of the settings and beats are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input proc_set_t              regs_gain_settings,
    input logic                   regs_gain_table_bank,
    input logic                   accum_gain_valid,
    input acc_beat_t              accum_gain_beat,
    input acc_desc_t              accum_gain_desc,
    input logic                   gain_mfilt_valid,
    input lane_beat_t             gain_mfilt_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input lane_desc_t             gain_mfilt_desc,
    input logic       [LATENCY:1] stage_valid_q,
    input logic                   table_stream_start,
    input logic                   table_stream_stop,
    input logic                   table_stream_valid
);

  localparam int unsigned COUNT_W_GATE = GATE_BEAT_W + 1;
  localparam int unsigned STREAMS = 2;

  // --------------------------------------------------------------------------
  // Checker state
  // --------------------------------------------------------------------------

  logic [                             STREAMS-1:0] stream_valid;
  logic [                             STREAMS-1:0] stream_first;
  logic [                             STREAMS-1:0] stream_last;
  logic [                   $clog2(LATENCY+1)-1:0] since_reset_q;
  logic [CHANNELS*(WEIGHT_W+1)+SHIFT_W+GAIN_W+1:0] used_settings;
  logic [CHANNELS*(WEIGHT_W+1)+SHIFT_W+GAIN_W+1:0] used_settings_q;
  logic                                            table_bank_q;
  logic                                            unit_busy;
  logic                                            settled;

  assign stream_valid = {gain_mfilt_valid, accum_gain_valid};
  assign stream_first = {gain_mfilt_beat.first, accum_gain_beat.first};
  assign stream_last = {gain_mfilt_beat.last, accum_gain_beat.last};

  assign used_settings = {
    regs_gain_settings.ch_enable,
    regs_gain_settings.weight,
    regs_gain_settings.combine_shift,
    regs_gain_settings.nir_gain,
    regs_gain_settings.gain_step
  };

  assign unit_busy = accum_gain_valid || |stage_valid_q;

  always_ff @(posedge clk) begin
    used_settings_q <= used_settings;
    table_bank_q    <= regs_gain_table_bank;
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
    else $error("slr_gain: stream %0d first beat inside a gate", stream);

    a_beats_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n) in_gate_q |-> stream_valid[stream])
    else $error("slr_gain: stream %0d gap after beat %0d", stream, beats_q);

    a_beat_in_gate :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[stream] |-> stream_first[stream] || in_gate_q)
    else $error("slr_gain: stream %0d beat outside a gate", stream);

    a_last_at_gate_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_valid[stream] |-> stream_last[stream] == (beat_index == COUNT_W_GATE'(GATE_BEATS - 1)))
    else
      $error(
          "slr_gain: stream %0d last flag %0b at beat %0d", stream, stream_last[stream], beat_index
      );
  end

  // --------------------------------------------------------------------------
  // Latency and descriptor
  // --------------------------------------------------------------------------

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> gain_mfilt_valid == $past(
      accum_gain_valid, LATENCY
  ))
  else $error("slr_gain: output beat not %0d cycles after its input beat", LATENCY);

  a_first_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && gain_mfilt_valid |-> gain_mfilt_beat.first == $past(
      accum_gain_beat.first, LATENCY
  ))
  else $error("slr_gain: first flag moved in the pipeline");

  a_desc_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      gain_mfilt_desc
  ) |-> gain_mfilt_valid && gain_mfilt_beat.first)
  else $error("slr_gain: lane noise changed away from a first beat");

  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      accum_gain_valid && accum_gain_beat.first |-> accum_gain_desc.count <= COUNT_W'(MAX_SHOTS))
  else $error("slr_gain: shot count %0d above %0d", accum_gain_desc.count, MAX_SHOTS);

  // --------------------------------------------------------------------------
  // Gain table stream
  // --------------------------------------------------------------------------

  a_table_value_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_stream_valid == stage_valid_q[GAIN_STAGE-1])
  else
    $error(
        "slr_gain: table value %0b for beat %0b at the gain multiply",
        table_stream_valid,
        stage_valid_q[GAIN_STAGE-1]
    );

  a_table_start_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_stream_start |-> !table_stream_valid && !table_stream_stop)
  else $error("slr_gain: table stream started while another runs");

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  // The unit keeps the set of the cycle before a gate's first beat, so the
  // active copy must already hold the gate's set by then
  a_settings_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_busy |-> used_settings == used_settings_q && regs_gain_table_bank == table_bank_q)
  else $error("slr_gain: settings or table bank changed during a gate");

endmodule

bind slr_gain slr_gain_chk u_slr_gain_chk (.*);

/* verilator lint_on SYNCASYNCNET */
