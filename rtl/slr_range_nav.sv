// ============================================================================
// slr_range_nav.sv : nav tag FIFO and shot matching
// ============================================================================

module slr_range_nav
  import slr_pkg::*;
  import slr_range_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     regs_range_flush,
    input  logic                     s_nav_tvalid,
    output logic                     s_nav_tready,
    input  logic        [ NAV_W-1:0] s_nav_tdata,
    input  logic                     capture_range_gate_end,
    input  logic        [ TAG_W-1:0] capture_nav_tag,
    output logic                     nav_snell_valid,
    output logic signed [SINE_W-1:0] nav_snell_sine,
    output logic                     nav_depth_stale
);

  // --------------------------------------------------------------------------
  // Tag FIFO
  // --------------------------------------------------------------------------

  nav_beat_t                   fifo_push_beat;
  nav_beat_t                   fifo_head;
  logic                        fifo_push;
  logic                        fifo_pop;
  logic                        fifo_full;
  logic                        fifo_empty;
  logic      [NAV_COUNT_W-1:0] fifo_count;

  // Beats that arrive during a flush are taken and dropped
  assign s_nav_tready        = rst_n && !fifo_full;
  assign fifo_push           = s_nav_tvalid && s_nav_tready && !regs_range_flush;
  assign fifo_push_beat.tag  = s_nav_tdata[TAG_W-1:0];
  assign fifo_push_beat.sine = s_nav_tdata[TAG_W+:SINE_W];

  slr_fifo #(
      .WIDTH($bits(nav_beat_t)),
      .DEPTH(NAV_FIFO_DEPTH)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fifo_push),
      .push_data(fifo_push_beat),
      .pop      (fifo_pop),
      .pop_data (fifo_head),
      .full     (fifo_full),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // --------------------------------------------------------------------------
  // Flush
  // --------------------------------------------------------------------------

  // The FIFO gives up one beat a cycle. Beats still held when the flush
  // ends are counted and popped from the head before any match, while new
  // beats queue behind them.
  logic [NAV_COUNT_W-1:0] drain_count_q;
  logic                   drain_pop;

  assign drain_pop = (regs_range_flush || drain_count_q != '0) && !fifo_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count_q <= '0;
    end else if (regs_range_flush || drain_pop) begin
      drain_count_q <= regs_range_flush ? fifo_count - NAV_COUNT_W'(drain_pop)
                                        : drain_count_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Match
  // --------------------------------------------------------------------------

  // The beats held in the end-of-gate cycle are examined from the head, one
  // a cycle, starting in that cycle. Beats that arrive later queue behind
  // them and are not examined. Each drop frees a place while at most one
  // beat can arrive a cycle, so the ready is the same as if all the drops
  // were made at once.
  logic                   scan_active_q;
  logic [NAV_COUNT_W-1:0] scan_left_q;
  logic [      TAG_W-1:0] scan_tag_q;
  logic                   scan_active;
  logic [NAV_COUNT_W-1:0] scan_left;
  logic [      TAG_W-1:0] scan_tag;
  logic [      TAG_W-1:0] tag_distance;
  logic                   head_equal;
  logic                   head_earlier;
  logic                   scan_examine;
  logic                   scan_drop;
  logic                   scan_take;
  logic                   scan_done;

  assign scan_active  = capture_range_gate_end || scan_active_q;
  assign scan_left    = capture_range_gate_end ? fifo_count : scan_left_q;
  assign scan_tag     = capture_range_gate_end ? capture_nav_tag : scan_tag_q;

  assign tag_distance = scan_tag - fifo_head.tag;
  assign head_equal   = (tag_distance == '0);
  assign head_earlier = !head_equal && !tag_distance[TAG_W-1];
  assign scan_examine = scan_active && (scan_left != '0);
  assign scan_drop    = scan_examine && head_earlier;
  assign scan_take    = scan_examine && head_equal;
  assign scan_done    = scan_active && !scan_drop;

  assign fifo_pop     = drain_pop || scan_drop || scan_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_left_q   <= '0;
    end else if (scan_active) begin
      scan_active_q <= scan_drop;
      scan_left_q   <= scan_left - NAV_COUNT_W'(scan_drop);
    end
  end

  always_ff @(posedge clk) begin
    if (capture_range_gate_end) begin
      scan_tag_q <= capture_nav_tag;
    end
  end

  // --------------------------------------------------------------------------
  // Beam sine
  // --------------------------------------------------------------------------

  logic                     sine_valid_q;
  logic                     sine_stale_q;
  logic signed [SINE_W-1:0] sine_latest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sine_valid_q <= 1'b0;
    end else begin
      sine_valid_q <= scan_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sine_stale_q <= 1'b0;
    end else if (scan_done) begin
      sine_stale_q <= !scan_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sine_latest_q <= '0;
    end else if (scan_take) begin
      sine_latest_q <= fifo_head.sine;
    end
  end

  assign nav_snell_valid = sine_valid_q;
  assign nav_snell_sine  = sine_latest_q;
  assign nav_depth_stale = sine_stale_q;

  // --------------------------------------------------------------------------
  // Unused inputs
  // --------------------------------------------------------------------------

  // Bits 63:32 of a nav beat are reserved
  logic unused_inputs;
  assign unused_inputs = &{1'b0, s_nav_tdata[NAV_W-1:TAG_W+SINE_W]};

endmodule
