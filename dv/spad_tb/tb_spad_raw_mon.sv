// ============================================================================
// tb_spad_raw_mon.sv : raw words of the readout against raw.txt
// ============================================================================

`include "tb_macros.svh"

// Checkers observe only the fields of the interface structs they need.
/* verilator lint_off UNUSEDSIGNAL */
// Bookkeeping is blocking so that it is complete within the edge; the
// properties read flops only.
/* verilator lint_off BLKSEQ */

module tb_spad_raw_mon
  import slr_spad_pkg::*;
  import tb_common_pkg::*;
  import tb_spad_pkg::*;
(
  input logic            clk,
  input logic            rst_sync_n,
  input spad_raw_item_t  read_pileup_item,
  input spad_hist_desc_t read_desc
);

  localparam int REPORT_LIMIT = 8;

  typedef struct {
    int                 beam;
    int                 word;
    logic [WORD_W-1:0]  counts;
    int                 line;
  } raw_word_t;

  string     folder;
  bit        compare;
  raw_word_t expected[$];
  int        next_word;
  int        mismatches;
  int        structure_errors;
  int        words_seen;
  int        word_index;
  int        packet_beam;
  bit        in_packet;

  // --------------------------------------------------------------------------
  // raw.txt
  // --------------------------------------------------------------------------
  function automatic void read_raw();
    int           file;
    int           line_number;
    string        line;
    string        words[$];
    longint       beam;
    longint       word;
    logic [255:0] value;
    raw_word_t    entry;

    file = $fopen({folder, "/raw.txt"}, "r");
    if (file == 0) return;
    compare     = 1'b1;
    line_number = 0;
    while ($fgets(line, file) > 0) begin
      line_number++;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 3 || !parse_decimal(words[0], beam) ||
          !parse_decimal(words[1], word) || words[2].len() != 16 ||
          !parse_hex(words[2], value)) begin
        `TB_ERROR(("raw.txt:%0d: cannot read '%s'", line_number, line))
        continue;
      end
      entry.beam   = int'(beam);
      entry.word   = int'(word);
      entry.counts = WORD_W'(value);
      entry.line   = line_number;
      expected.push_back(entry);
    end
    $fclose(file);
  endfunction

  initial begin
    compare          = 1'b0;
    next_word        = 0;
    mismatches       = 0;
    structure_errors = 0;
    words_seen       = 0;
    if ($value$plusargs("case=%s", folder)) read_raw();
  end

  // --------------------------------------------------------------------------
  // Items
  // --------------------------------------------------------------------------
  // Words of a packet are numbered from 0 at its header, guard words first.
  // The guard flag and the word count follow from the settings of the
  // histogram under readout.
  function automatic int guard_words(spad_cfg_t cfg);
    int dead;
    dead = int'(cfg.dead_bins);
    return (cfg.mode == MODE_DEAD) ? (dead + WORD_BINS - 1) / WORD_BINS : 0;
  endfunction

  function automatic void structure_error(string text);
    structure_errors++;
    `TB_ERROR(("%s", text))
  endfunction

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      in_packet   = 1'b0;
      word_index  = 0;
      packet_beam = 0;
    end else if (read_pileup_item.valid === 1'b1) begin
      case (read_pileup_item.kind)
        ITEM_HEADER: begin
          if (in_packet) structure_error($sformatf("raw item: header of beam %0d inside the packet of beam %0d",
                                                   read_pileup_item.beam, packet_beam));
          in_packet   = 1'b1;
          word_index  = 0;
          packet_beam = int'(read_pileup_item.beam);
        end
        ITEM_WORD: begin
          words_seen++;
          if (!in_packet || int'(read_pileup_item.beam) != packet_beam) begin
            structure_error($sformatf("raw item: word of beam %0d outside its packet",
                                      read_pileup_item.beam));
          end
          if (read_pileup_item.guard !== (word_index < guard_words(read_desc.cfg))) begin
            structure_error($sformatf("raw item: word %0d of beam %0d has guard %0b, %0d guard words",
                                      word_index, read_pileup_item.beam, read_pileup_item.guard,
                                      guard_words(read_desc.cfg)));
          end
          if (compare) begin
            if (next_word >= expected.size()) begin
              mismatches++;
              `TB_ERROR(("raw item %0d (beam %0d word %0d %016h) is beyond the %0d words of raw.txt",
                         next_word, read_pileup_item.beam, word_index,
                         read_pileup_item.counts, expected.size()))
            end else if (expected[next_word].beam != int'(read_pileup_item.beam) ||
                         expected[next_word].word != word_index ||
                         expected[next_word].counts !== read_pileup_item.counts) begin
              mismatches++;
              if (mismatches <= REPORT_LIMIT) begin
                `TB_ERROR(("raw item %0d (raw.txt:%0d) differs: got beam %0d word %0d %016h, expected beam %0d word %0d %016h",
                           next_word, expected[next_word].line, read_pileup_item.beam,
                           word_index, read_pileup_item.counts, expected[next_word].beam,
                           expected[next_word].word, expected[next_word].counts))
              end else begin
                tb_common_pkg::errors++;
              end
            end
            next_word++;
          end
          word_index++;
        end
        ITEM_TRAILER: begin
          if (!in_packet || int'(read_pileup_item.beam) != packet_beam) begin
            structure_error($sformatf("raw item: trailer of beam %0d outside its packet",
                                      read_pileup_item.beam));
          end else if (word_index != (int'(read_desc.cfg.num_bins) / WORD_BINS +
                                      guard_words(read_desc.cfg))) begin
            structure_error($sformatf("raw item: beam %0d sent %0d words, expected %0d",
                                      packet_beam, word_index,
                                      int'(read_desc.cfg.num_bins) / WORD_BINS +
                                          guard_words(read_desc.cfg)));
          end
          in_packet = 1'b0;
        end
        default: structure_error($sformatf("raw item: kind %0d", read_pileup_item.kind));
      endcase
    end
  end

  function automatic void report();
    if (compare && next_word < expected.size()) begin
      tb_common_pkg::errors++;
      $error("raw.txt: %0d of %0d words not seen, the first at raw.txt:%0d",
             expected.size() - next_word, expected.size(), expected[next_word].line);
    end
    if (compare && mismatches > REPORT_LIMIT) begin
      $display("%0d raw words differ from raw.txt, the first %0d reported", mismatches,
               REPORT_LIMIT);
    end
    $display("raw monitor: %0d words seen, %0s", words_seen,
             compare ? $sformatf("%0d in raw.txt", expected.size()) : "no raw.txt");
  endfunction

endmodule
