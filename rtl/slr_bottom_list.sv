// ============================================================================
// slr_bottom_list.sv : eight strongest candidates, sorted by amplitude
// ============================================================================

module slr_bottom_list
  import slr_pkg::*;
  import slr_bottom_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      line_list_clear,
    input  logic                      cand_list_valid_s3,
    input  logic   [      FILT_W-1:0] cand_list_amp_s3,
    input  logic                      cand_list_valid,
    input  entry_t                    cand_list_entry,
    input  logic                      cand_list_done,
    output logic   [LIST_ENTRIES-1:0] list_select_valid,
    output entry_t [LIST_ENTRIES-1:0] list_select_entry,
    output logic                      list_select_done
);

  logic   [LIST_ENTRIES-1:0] valid_q;
  entry_t [LIST_ENTRIES-1:0] entry_q;
  logic   [LIST_ENTRIES-1:0] keep_q;
  logic   [LIST_ENTRIES-1:0] keep_above;
  logic   [LIST_ENTRIES-1:0] rank_old;
  logic                      rank_new;
  logic   [LIST_ENTRIES-1:0] keep_next;
  logic   [LIST_ENTRIES-1:0] valid_next;
  entry_t [LIST_ENTRIES-1:0] entry_next;
  logic                      done_q;

  // --------------------------------------------------------------------------
  // Rank
  // --------------------------------------------------------------------------

  // The amplitude compare is made one cycle ahead, against the list as it
  // stands after the insertion of this cycle, so that the insertion selects
  // come from a register. Entries at or above the new amplitude keep their
  // place, so of two equal amplitudes the earlier candidate ranks higher.
  always_comb begin
    for (int index = 0; index < LIST_ENTRIES; index++) begin
      rank_old[index] = valid_q[index] && entry_q[index].amp >= cand_list_amp_s3;
    end
    rank_new  = cand_list_entry.amp >= cand_list_amp_s3;
    keep_next = rank_old;
    if (cand_list_valid) begin
      for (int index = 0; index < LIST_ENTRIES; index++) begin
        if (keep_q[index]) begin
          keep_next[index] = rank_old[index];
        end else if (keep_above[index]) begin
          keep_next[index] = rank_new;
        end else if (index > 0) begin
          keep_next[index] = rank_old[index-1];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= '0;
    end else if (line_list_clear) begin
      keep_q <= '0;
    end else if (cand_list_valid_s3) begin
      keep_q <= keep_next;
    end
  end

  // --------------------------------------------------------------------------
  // Insertion
  // --------------------------------------------------------------------------

  // The valid entries form a prefix, so keep does too, and the entry past the
  // last is dropped.
  always_comb begin
    keep_above = {keep_q[LIST_ENTRIES-2:0], 1'b1};
    valid_next = '0;
    entry_next = entry_q;
    for (int index = 0; index < LIST_ENTRIES; index++) begin
      if (keep_q[index]) begin
        valid_next[index] = valid_q[index];
        entry_next[index] = entry_q[index];
      end else if (keep_above[index]) begin
        valid_next[index] = 1'b1;
        entry_next[index] = cand_list_entry;
      end else if (index > 0) begin
        valid_next[index] = valid_q[index-1];
        entry_next[index] = entry_q[index-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= cand_list_done;
      if (line_list_clear) begin
        valid_q <= '0;
      end else if (cand_list_valid) begin
        valid_q <= valid_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cand_list_valid) begin
      entry_q <= entry_next;
    end
  end

  assign list_select_valid = valid_q;
  assign list_select_entry = entry_q;
  assign list_select_done  = done_q;

endmodule
