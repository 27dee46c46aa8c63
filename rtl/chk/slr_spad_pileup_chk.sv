// ============================================================================
// slr_spad_pileup_chk.sv : bound assertions for slr_spad_pileup
// ============================================================================

// The assertions sample rst_n in disable iff, which Verilator reports against
// the asynchronous reset of the design
/* verilator lint_off SYNCASYNCNET */
// The checker takes whole structs of the unit and reads some fields only
/* verilator lint_off UNUSEDSIGNAL */

module slr_spad_pileup_chk
  import slr_spad_pkg::*;
#(
    parameter int LATENCY = 17
) (
    input logic                clk,
    input logic                rst_n,
    input spad_hist_desc_t     read_desc,
    input spad_raw_item_t      read_pileup_item,
    input spad_corr_item_t     pileup_pack_item,
    input spad_pileup_counts_t pileup_regs_counts
);

  // verilog_format: off
  // Largest corrected value, ln(2048) times 1,024 shots in UQ16.16
  localparam logic [CORR_W-1:0] CORR_MAX = 32'd7809 << CORR_FRAC;
  // verilog_format: on

  // Failure count, read by testbenches
  int unsigned failures = 0;

  typedef struct packed {
    logic                              shown;
    spad_item_e                        kind;
    logic                              last;
    logic [BEAM_W-1:0]                 beam;
    logic                              raw;
    logic [WORD_BINS-1:0][COUNT_W-1:0] counts;
    logic [CLASS_W-1:0]                full;
  } pending_t;

  // --------------------------------------------------------------------------
  // Input order
  // --------------------------------------------------------------------------

  logic               in_packet_q;
  logic               in_output_seen_q;
  logic               in_hist_q;
  logic [CLASS_W-1:0] in_full_q;
  logic               in_word;
  logic               in_shown;
  logic [CLASS_INC_W-1:0] in_word_full;

  assign in_word  = read_pileup_item.valid && read_pileup_item.kind == ITEM_WORD;
  assign in_shown = read_pileup_item.valid && !(in_word && read_pileup_item.guard);

  always_comb begin
    in_word_full = '0;
    for (int l = 0; l < WORD_BINS; l++) begin
      in_word_full = in_word_full + CLASS_INC_W'(read_pileup_item.counts[l] == '1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q      <= 1'b0;
      in_output_seen_q <= 1'b0;
      in_hist_q        <= 1'b0;
      in_full_q        <= '0;
    end else if (read_pileup_item.valid) begin
      case (read_pileup_item.kind)
        ITEM_HEADER: begin
          in_packet_q      <= 1'b1;
          in_output_seen_q <= 1'b0;
          in_hist_q        <= 1'b1;
          in_full_q        <= '0;
        end
        ITEM_WORD: begin
          if (!read_pileup_item.guard) begin
            in_output_seen_q <= 1'b1;
            in_full_q        <= in_full_q + CLASS_W'(in_word_full);
          end
        end
        default: begin
          in_packet_q <= 1'b0;
          in_hist_q   <= !read_pileup_item.last;
        end
      endcase
    end
  end

  a_in_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pileup_item.valid |-> read_pileup_item.kind inside {ITEM_HEADER, ITEM_WORD, ITEM_TRAILER})
  else begin
    failures++;
    $error("slr_spad_pileup: item of unknown kind");
  end

  a_in_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pileup_item.valid && read_pileup_item.kind == ITEM_HEADER |-> !in_packet_q)
  else begin
    failures++;
    $error("slr_spad_pileup: header inside a packet");
  end

  a_in_body :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pileup_item.valid && read_pileup_item.kind != ITEM_HEADER |-> in_packet_q)
  else begin
    failures++;
    $error("slr_spad_pileup: word or trailer outside a packet");
  end

  a_in_guard_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_word && read_pileup_item.guard |-> !in_output_seen_q)
  else begin
    failures++;
    $error("slr_spad_pileup: guard word after an output word");
  end

  a_in_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pileup_item.valid && read_pileup_item.last |-> read_pileup_item.kind == ITEM_TRAILER)
  else begin
    failures++;
    $error("slr_spad_pileup: last on an item other than a trailer");
  end

  a_in_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_hist_q |-> $stable(read_desc))
  else begin
    failures++;
    $error("slr_spad_pileup: descriptor changed within a histogram");
  end

  // --------------------------------------------------------------------------
  // Latency and pass-through
  // --------------------------------------------------------------------------

  pending_t pending_in;
  pending_t pending_q [LATENCY];

  always_comb begin
    pending_in.shown  = in_shown;
    pending_in.kind   = read_pileup_item.kind;
    pending_in.last   = read_pileup_item.last;
    pending_in.beam   = read_pileup_item.beam;
    pending_in.raw    = !(read_desc.cfg.mode inside {MODE_DEAD, MODE_FIRST});
    pending_in.counts = read_pileup_item.counts;
    pending_in.full   = in_full_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LATENCY; s++) begin
        pending_q[s] <= '0;
      end
    end else begin
      pending_q[0] <= pending_in;
      for (int s = 1; s < LATENCY; s++) begin
        pending_q[s] <= pending_q[s-1];
      end
    end
  end

  pending_t due;
  logic     out_word;
  logic     out_trailer;

  assign due         = pending_q[LATENCY-1];
  assign out_word    = pileup_pack_item.valid && pileup_pack_item.kind == ITEM_WORD;
  assign out_trailer = pileup_pack_item.valid && pileup_pack_item.kind == ITEM_TRAILER;

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pileup_pack_item.valid == due.shown)
  else begin
    failures++;
    $error("slr_spad_pileup: output item valid %0d, expected %0d after %0d cycles",
           pileup_pack_item.valid, due.shown, LATENCY);
  end

  a_out_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      pileup_pack_item.valid |-> pileup_pack_item.kind == due.kind &&
      pileup_pack_item.last == due.last && pileup_pack_item.beam == due.beam)
  else begin
    failures++;
    $error("slr_spad_pileup: kind, last or beam changed on the way");
  end

  a_out_raw :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_word && due.raw |-> pileup_pack_item.values == {
      due.counts[3], CORR_FRAC'(0), due.counts[2], CORR_FRAC'(0),
      due.counts[1], CORR_FRAC'(0), due.counts[0], CORR_FRAC'(0)})
  else begin
    failures++;
    $error("slr_spad_pileup: raw values differ from the counts");
  end

  // --------------------------------------------------------------------------
  // Corrected values
  // --------------------------------------------------------------------------

  logic                   values_in_range;
  logic                   empty_bins_zero;
  logic [CLASS_INC_W-1:0] out_saturated;

  always_comb begin
    values_in_range = 1'b1;
    empty_bins_zero = 1'b1;
    out_saturated   = '0;
    for (int l = 0; l < WORD_BINS; l++) begin
      if (pileup_pack_item.values[l] != CORR_SATURATED && pileup_pack_item.values[l] > CORR_MAX) begin
        values_in_range = 1'b0;
      end
      if (due.counts[l] == '0 && pileup_pack_item.values[l] != '0) begin
        empty_bins_zero = 1'b0;
      end
      out_saturated = out_saturated + CLASS_INC_W'(pileup_pack_item.values[l] == CORR_SATURATED);
    end
  end

  a_out_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_word && !due.raw |-> values_in_range)
  else begin
    failures++;
    $error("slr_spad_pileup: corrected value above %h", CORR_MAX);
  end

  a_out_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_word && !due.raw |-> empty_bins_zero)
  else begin
    failures++;
    $error("slr_spad_pileup: empty bin corrected to a non-zero value");
  end

  a_out_other_values :
  assert property (@(posedge clk) disable iff (!rst_n)
      pileup_pack_item.valid && !out_word |-> pileup_pack_item.values == '0)
  else begin
    failures++;
    $error("slr_spad_pileup: values on a header or trailer");
  end

  // --------------------------------------------------------------------------
  // Word counts and bin classes
  // --------------------------------------------------------------------------

  logic [CLASS_W-1:0] out_saturated_q;
  logic [CLASS_W-1:0] out_bins_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_saturated_q <= '0;
      out_bins_q      <= '0;
    end else if (pileup_pack_item.valid && pileup_pack_item.kind == ITEM_HEADER) begin
      out_saturated_q <= '0;
      out_bins_q      <= '0;
    end else if (out_word) begin
      out_saturated_q <= out_saturated_q + CLASS_W'(out_saturated);
      out_bins_q      <= out_bins_q + CLASS_W'(WORD_BINS);
    end
  end

  a_counts_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !out_word |-> pileup_regs_counts == '0)
  else begin
    failures++;
    $error("slr_spad_pileup: bin counts without an output word");
  end

  a_counts_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_word |-> pileup_regs_counts.saturated == out_saturated)
  else begin
    failures++;
    $error("slr_spad_pileup: %0d saturated bins counted, %0d sent", pileup_regs_counts.saturated,
           out_saturated);
  end

  a_counts_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_word |-> int'(pileup_regs_counts.full) == int'(due.counts[0] == '1) +
      int'(due.counts[1] == '1) + int'(due.counts[2] == '1) + int'(due.counts[3] == '1))
  else begin
    failures++;
    $error("slr_spad_pileup: %0d full bins counted", pileup_regs_counts.full);
  end

  a_classes_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_trailer |-> pileup_pack_item.classes.full == due.full)
  else begin
    failures++;
    $error("slr_spad_pileup: trailer gives %0d full bins, expected %0d",
           pileup_pack_item.classes.full, due.full);
  end

  a_classes_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_trailer |-> pileup_pack_item.classes.saturated == out_saturated_q)
  else begin
    failures++;
    $error("slr_spad_pileup: trailer gives %0d saturated bins, %0d were sent",
           pileup_pack_item.classes.saturated, out_saturated_q);
  end

  a_classes_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_trailer |-> pileup_pack_item.classes.negative <= pileup_pack_item.classes.no_info &&
      int'(pileup_pack_item.classes.no_info) + int'(pileup_pack_item.classes.saturated) <=
      int'(out_bins_q))
  else begin
    failures++;
    $error("slr_spad_pileup: trailer classes exceed the bins sent");
  end

  a_classes_raw :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_trailer && due.raw |-> pileup_pack_item.classes.no_info == '0 &&
      pileup_pack_item.classes.saturated == '0 && pileup_pack_item.classes.negative == '0)
  else begin
    failures++;
    $error("slr_spad_pileup: raw-mode trailer with correction classes");
  end

  a_classes_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      pileup_pack_item.valid && !out_trailer |-> pileup_pack_item.classes == '0)
  else begin
    failures++;
    $error("slr_spad_pileup: classes on a header or word");
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  logic in_dead_word;
  logic in_trailer_q;
  logic out_corrected;

  assign in_dead_word = in_word && read_desc.cfg.mode == MODE_DEAD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_trailer_q <= 1'b0;
    end else begin
      in_trailer_q <= read_pileup_item.valid && read_pileup_item.kind == ITEM_TRAILER;
    end
  end

  always_comb begin
    out_corrected = 1'b0;
    for (int l = 0; l < WORD_BINS; l++) begin
      if (pileup_pack_item.values[l] != '0 && pileup_pack_item.values[l] != CORR_SATURATED) begin
        out_corrected = 1'b1;
      end
    end
  end

  c_guard_word :
  cover property (@(posedge clk) disable iff (!rst_n) in_word && read_pileup_item.guard);

  c_header_after_trailer :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_trailer_q && read_pileup_item.valid && read_pileup_item.kind == ITEM_HEADER);

  c_dead_rotation_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_dead_word && read_desc.cfg.dead_bins[LANE_W-1:0] == LANE_W'(0));

  c_dead_rotation_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_dead_word && read_desc.cfg.dead_bins[LANE_W-1:0] == LANE_W'(1));

  c_dead_rotation_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_dead_word && read_desc.cfg.dead_bins[LANE_W-1:0] == LANE_W'(2));

  c_dead_rotation_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_dead_word && read_desc.cfg.dead_bins[LANE_W-1:0] == LANE_W'(3));

  c_dead_longest :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_dead_word && read_desc.cfg.dead_bins == '1);

  c_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) out_word && !due.raw && out_corrected);

  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) out_word && out_saturated != '0);

  c_negative :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_trailer && pileup_pack_item.classes.negative != '0);

  c_no_info_not_negative :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_trailer && pileup_pack_item.classes.no_info > pileup_pack_item.classes.negative);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) out_word && pileup_regs_counts.full != '0);

endmodule

bind slr_spad_pileup slr_spad_pileup_chk #(.LATENCY(LATENCY)) u_slr_spad_pileup_chk (.*);

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */
