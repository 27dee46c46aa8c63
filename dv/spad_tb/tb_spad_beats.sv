// ============================================================================
// tb_spad_beats.sv : histogram stream monitor and expected beat compare
// ============================================================================

`include "tb_macros.svh"

module tb_spad_beats
  import slr_spad_pkg::*;
  import tb_common_pkg::*;
  import tb_spad_pkg::*;
(
  input  logic                   clk,
  input  longint                 cycle,
  input  logic                   rst_n,
  input  logic                   m_hist_tvalid,
  input  logic                   m_hist_tready,
  input  logic [HIST_DATA_W-1:0] m_hist_tdata,
  input  logic                   m_hist_tlast,

  output int                     received,
  output int                     expected_count
);

  localparam int REPORT_LIMIT = 8;

  typedef struct {
    logic [HIST_DATA_W-1:0] data;
    logic                   last;
    longint                 cycle;
    int                     position;
  } beat_t;

  typedef struct {
    logic [HIST_DATA_W-1:0] data;
    logic                   last;
    int                     line;
  } expected_beat_t;

  string          folder;
  bit             compare;
  expected_beat_t expected[$];
  beat_t          beats[$];
  longint         header_cycles[$];
  int             mismatches;
  int             position;

  // --------------------------------------------------------------------------
  // expected.txt
  // --------------------------------------------------------------------------
  function automatic void read_expected();
    int             file;
    int             line_number;
    string          line;
    string          words[$];
    logic [255:0]   value;
    expected_beat_t beat;

    file = $fopen({folder, "/expected.txt"}, "r");
    if (file == 0) begin
      `TB_ERROR(("cannot open %s/expected.txt", folder))
      return;
    end
    line_number = 0;
    while ($fgets(line, file) > 0) begin
      line_number++;
      split_words(line, words);
      if (words.size() == 0) continue;
      beat.line = line_number;
      if (words.size() != 2 || words[0].len() != 64 || !parse_hex(words[0], value) ||
          !(words[1] == "0" || words[1] == "1")) begin
        `TB_ERROR(("expected.txt:%0d: cannot read '%s'", line_number, line))
        continue;
      end
      beat.data = value;
      beat.last = words[1] == "1";
      expected.push_back(beat);
    end
    $fclose(file);
  endfunction

  // --------------------------------------------------------------------------
  // Queries of the case runner and the directed tests
  // --------------------------------------------------------------------------
  // Cycle of the first header taken after the given cycle, or -1
  function automatic longint header_after(longint after);
    foreach (header_cycles[i]) begin
      if (header_cycles[i] > after) return header_cycles[i];
    end
    return -1;
  endfunction

  function automatic void forget_beats();
    beats.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  initial begin
    compare        = $value$plusargs("case=%s", folder);
    received       = 0;
    expected_count = 0;
    mismatches     = 0;
    position       = 0;
    if (compare) begin
      read_expected();
      expected_count = expected.size();
    end
    forever begin
      @(posedge clk);
      // A reset drops a packet in flight, so the next beat is a header
      if (rst_n !== 1'b1) position = 0;
      if (rst_n === 1'b1 && m_hist_tvalid === 1'b1 && m_hist_tready === 1'b1) begin
        beat_t beat;
        beat.data     = m_hist_tdata;
        beat.last     = m_hist_tlast;
        beat.cycle    = cycle;
        beat.position = position;
        beats.push_back(beat);
        if (position == 0) header_cycles.push_back(cycle);
        if (compare) begin
          if (received >= expected.size()) begin
            mismatches++;
            `TB_ERROR(("cycle %0d: beat %0d is beyond the %0d beats of expected.txt: %s (%s)",
                       cycle, received, expected.size(), beat_text(beat.data, beat.last),
                       beat_fields(beat.data, position, beat.last)))
          end else if (beat.data !== expected[received].data ||
                       beat.last !== expected[received].last) begin
            mismatches++;
            if (mismatches <= REPORT_LIMIT) begin
              `TB_ERROR(("cycle %0d: beat %0d (expected.txt:%0d) differs\n  got      %s\n  expected %s\n  got      %s\n  expected %s",
                         cycle, received, expected[received].line,
                         beat_text(beat.data, beat.last),
                         beat_text(expected[received].data, expected[received].last),
                         beat_fields(beat.data, position, beat.last),
                         beat_fields(expected[received].data, position,
                                     expected[received].last)))
            end else begin
              tb_common_pkg::errors++;
            end
          end
        end
        received++;
        position = m_hist_tlast ? 0 : position + 1;
      end
    end
  end

  function automatic void report();
    if (compare && mismatches > REPORT_LIMIT) begin
      $display("%0d beats differ from expected.txt, the first %0d reported", mismatches,
               REPORT_LIMIT);
    end
    $display("%0d beats received, %0d in expected.txt, %0d headers", received,
             expected.size(), header_cycles.size());
  endfunction

endmodule
