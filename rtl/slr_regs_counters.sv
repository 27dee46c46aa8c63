// ============================================================================
// slr_regs_counters.sv : event counters and next sequence number
// ============================================================================

module slr_regs_counters
  import slr_pkg::*;
#(
    parameter int COUNTERS = 10
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [COUNTERS-1:0]                counter_event,
    input  logic                               map_counters_clear,
    input  logic                               capture_regs_accepted,
    input  logic                               capture_regs_overrun,
    output logic [COUNTERS-1:0][COUNTER_W-1:0] counters_map_value,
    output logic [   SEQ_W-1:0]                counters_map_seq_next
);

  // --------------------------------------------------------------------------
  // Saturating counters
  // --------------------------------------------------------------------------

  // An event in the cycle of a clear is counted after it. The clear is
  // decoded late from the write port, so it is registered together with the
  // events of its cycle, and in the cycle after it the counters read as
  // those events and count on from them.
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= map_counters_clear;
    end
  end

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    logic                 clear_event_q;
    logic [COUNTER_W-1:0] count_q;
    logic [COUNTER_W-1:0] count_view;
    logic                 count_step;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clear_event_q <= 1'b0;
      end else if (map_counters_clear) begin
        clear_event_q <= counter_event[index];
      end
    end

    assign count_view = clear_q ? COUNTER_W'(clear_event_q) : count_q;
    assign count_step = counter_event[index] && count_view != '1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (clear_q || count_step) begin
        count_q <= count_view + COUNTER_W'(count_step);
      end
    end

    assign counters_map_value[index] = count_view;
  end

  // --------------------------------------------------------------------------
  // Next sequence number
  // --------------------------------------------------------------------------

  // Every counted trigger takes a number, overruns included. The number wraps
  // and the counter clear leaves it alone.
  logic [SEQ_W-1:0] seq_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_q <= '0;
    end else if (capture_regs_accepted || capture_regs_overrun) begin
      seq_next_q <= seq_next_q + SEQ_W'(capture_regs_accepted) + SEQ_W'(capture_regs_overrun);
    end
  end

  assign counters_map_seq_next = seq_next_q;

endmodule
