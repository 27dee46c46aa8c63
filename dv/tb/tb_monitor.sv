// ============================================================================
// tb_monitor.sv : record scoreboard, record slots and shot sequence numbers
// ============================================================================

`include "tb_macros.svh"

module tb_monitor
  import tb_pkg::*;
(
  input  logic                clk,
  input  longint              cycle,
  input  logic                rst_n,
  input  logic                m_rec_tvalid,
  input  logic                m_rec_tready,
  input  logic [RECORD_W-1:0] m_rec_tdata,
  input  logic                m_rec_tlast,
  input  logic                shot_seq_valid,
  input  logic [SEQ_W-1:0]    shot_seq_number,
  output int                  records_expected,
  output int                  records_received,
  output int                  records_lost,
  output longint              announced_total
);

  typedef struct {
    longint  due;
    record_t record;
    bit      lost;
    int      line;
  } expected_t;

  expected_t expected[$];
  longint    announced;

  // --------------------------------------------------------------------------
  // Internal reset as the ports see it
  // --------------------------------------------------------------------------
  logic port_reset;

  tb_reset_mirror u_reset (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_reset(port_reset)
  );

  // --------------------------------------------------------------------------
  // Expected records
  // --------------------------------------------------------------------------
  function automatic void read_expected(string folder);
    int        file;
    int        line_number;
    int        fields;
    string     line;
    string     word;
    expected_t entry;
    longint    previous;

    previous    = -1;
    line_number = 0;
    file = $fopen({folder, "/expect.txt"}, "r");
    if (file == 0) begin
      `TB_ERROR(("cannot open %s/expect.txt", folder))
      return;
    end
    while ($fgets(line, file) > 0) begin
      line_number++;
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word.substr(0, 0) == "#" || (word.len() >= 2 && word.substr(0, 1) == "//")) continue;
      entry.line = line_number;
      word       = "";
      fields     = $sscanf(line, "%d %h", entry.due, entry.record);
      entry.lost = 1'b0;
      if ($sscanf(line, "%d %h %s", entry.due, entry.record, word) == 3) begin
        entry.lost = word == "lost";
        if (!entry.lost) fields = 0;
      end
      if (fields != 2) begin
        `TB_ERROR(("expect.txt:%0d: cannot read '%s'", line_number, line))
        continue;
      end
      if (entry.due <= previous) begin
        `TB_ERROR(("expect.txt:%0d: due cycle %0d does not follow %0d", line_number, entry.due,
                   previous))
      end
      previous = entry.due;
      expected.push_back(entry);
    end
    $fclose(file);
  endfunction

  // --------------------------------------------------------------------------
  // Per-cycle checks
  // --------------------------------------------------------------------------
  initial begin
    string         folder;
    longint        at;
    int            next_record;
    int            due_count;
    int            transfers_before;
    int            transfers_before_previous;
    int            held;
    bit            in_reset;
    bit            was_in_reset;
    bit            previous_valid;
    bit            previous_ready;
    logic [RECORD_W-1:0] previous_data;
    bit            first_visible;
    record_t       got;
    string         dump_path;
    int            dump_file;

    dump_file = 0;
    if ($value$plusargs("case=%s", folder)) read_expected(folder);
    if ($value$plusargs("record_dump=%s", dump_path)) begin
      dump_file = $fopen(dump_path, "w");
      if (dump_file == 0) `TB_ERROR(("cannot write the record dump %s", dump_path))
      else $fdisplay(dump_file, "# Records received by the testbench: transfer cycle, record");
    end
    records_expected          = expected.size();
    records_received          = 0;
    records_lost              = 0;
    announced                 = 0;
    announced_total           = 0;
    next_record               = 0;
    due_count                 = 0;
    transfers_before          = 0;
    transfers_before_previous = 0;
    was_in_reset              = 1'b1;
    previous_valid            = 1'b0;
    previous_ready            = 1'b0;
    previous_data             = '0;

    forever begin
      @(posedge clk);
      at       = cycle;
      in_reset = port_reset;

      if (in_reset) begin
        // Records in the queue when the reset starts are lost. A record due in
        // the first reset cycle was written into the queue at the edge before.
        if (!was_in_reset) begin
          while (next_record < expected.size() && expected[next_record].due <= at) begin
            if (expected[next_record].lost) begin
              $display("cycle %0d: record of expect.txt:%0d (due %0d, SEQ %0d) lost at the reset",
                       at, expected[next_record].line, expected[next_record].due,
                       expected[next_record].record.seq);
            end else begin
              `TB_ERROR(("cycle %0d: record of expect.txt:%0d (due %0d, SEQ %0d) was not transferred before the reset",
                         at, expected[next_record].line, expected[next_record].due,
                         expected[next_record].record.seq))
            end
            next_record++;
            records_lost++;
          end
        end
        announced      = 0;
        previous_valid = 1'b0;
        previous_ready = 1'b0;
      end else begin
        if ($isunknown(m_rec_tvalid) || $isunknown(shot_seq_valid)) begin
          `TB_ERROR(("cycle %0d: m_rec_tvalid or shot_seq_valid unknown", at))
        end
        if (m_rec_tlast !== 1'b1) `TB_ERROR(("cycle %0d: m_rec_tlast is not 1", at))

        // Valid held and data stable until taken
        if (previous_valid && !previous_ready) begin
          if (m_rec_tvalid !== 1'b1) begin
            `TB_ERROR(("cycle %0d: m_rec_tvalid dropped before the record was taken", at))
          end else if (m_rec_tdata !== previous_data) begin
            `TB_ERROR(("cycle %0d: m_rec_tdata changed while stalled", at))
          end
        end

        // Slot: a record due now with the queue empty in the cycle before
        held = due_count - transfers_before_previous;
        if (due_count < expected.size() && expected[due_count].due == at && held == 0 &&
            m_rec_tvalid !== 1'b1) begin
          `TB_ERROR(("cycle %0d: record of expect.txt:%0d is due and the queue was empty, but m_rec_tvalid is low",
                     at, expected[due_count].line))
        end

        first_visible = m_rec_tvalid && !(previous_valid && !previous_ready);
        if (m_rec_tvalid === 1'b1) begin
          got = record_t'(m_rec_tdata);
          if (next_record >= expected.size()) begin
            if (first_visible) begin
              `TB_ERROR(("cycle %0d: record beyond the %0d expected: %s", at, expected.size(),
                         record_text(got)))
            end
          end else if (at < expected[next_record].due) begin
            if (first_visible) begin
              `TB_ERROR(("cycle %0d: record of expect.txt:%0d is visible before its due cycle %0d",
                         at, expected[next_record].line, expected[next_record].due))
            end
          end
          if (first_visible && longint'(got.seq) >= announced) begin
            `TB_ERROR(("cycle %0d: record SEQ %0d was never announced on shot_seq_number (%0d announced since the reset)",
                       at, got.seq, announced))
          end

          // Transfer
          if (m_rec_tready === 1'b1) begin
            if (dump_file != 0) $fdisplay(dump_file, "%0d %064h", at, m_rec_tdata);
            if (next_record < expected.size()) begin
              if (expected[next_record].lost) begin
                `TB_ERROR(("cycle %0d: record of expect.txt:%0d is marked lost at a reset but was transferred",
                           at, expected[next_record].line))
              end
              if (m_rec_tdata !== RECORD_W'(expected[next_record].record)) begin
                `TB_ERROR(("cycle %0d: record of expect.txt:%0d differs:%s", at,
                           expected[next_record].line,
                           record_diff(got, expected[next_record].record)))
              end
              next_record++;
            end
            records_received++;
          end
        end

        // Shot sequence numbers count from 0 after every reset
        if (shot_seq_valid === 1'b1) begin
          if (shot_seq_number !== SEQ_W'(announced)) begin
            `TB_ERROR(("cycle %0d: shot_seq_number %0d, expected %0d", at, shot_seq_number,
                       SEQ_W'(announced)))
          end
          announced++;
          announced_total++;
        end

        previous_valid = m_rec_tvalid === 1'b1;
        previous_ready = m_rec_tready === 1'b1;
        previous_data  = m_rec_tdata;
      end

      // Counts for the next cycle
      while (due_count < expected.size() && expected[due_count].due <= at) due_count++;
      transfers_before_previous = transfers_before;
      transfers_before          = records_received + records_lost;
      was_in_reset              = in_reset;
    end
  end

endmodule
