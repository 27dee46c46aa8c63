// ============================================================================
// tb_common_pkg.sv : error count, watchdog and helpers of both testbenches
// ============================================================================

package tb_common_pkg;

  // --------------------------------------------------------------------------
  // Errors and watchdog
  // --------------------------------------------------------------------------
  // Set once here and counted up or moved by every checker and driver, so the
  // initial values are intended.
  /* verilator lint_off PROCASSINIT */

  // Errors seen by the testbench and its checkers
  int unsigned errors = 0;

  // Last cycle the run may reach. A bench either sets it once, or sets
  // command_deadlines and lets every command push it out to the command's own
  // cycles plus command_slack.
  longint      deadline          = 0;
  bit          command_deadlines = 1'b0;
  longint      command_slack     = 0;

  /* verilator lint_on PROCASSINIT */

  function automatic void push_deadline(longint last_cycle);
    if (command_deadlines && last_cycle + command_slack > deadline) begin
      deadline = last_cycle + command_slack;
    end
  endfunction

  // --------------------------------------------------------------------------
  // AXI4-Lite responses
  // --------------------------------------------------------------------------
  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // xorshift32, so a random pattern is the same in every simulator
  function automatic int unsigned next_random(int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // Words of a line, up to a # comment. Characters are compared as numbers,
  // because one simulator reads the escape "\r" as a plain r.
  localparam byte CHAR_TAB     = 8'h09;
  localparam byte CHAR_NEWLINE = 8'h0A;
  localparam byte CHAR_RETURN  = 8'h0D;
  localparam byte CHAR_SPACE   = 8'h20;
  localparam byte CHAR_HASH    = 8'h23;

  function automatic void split_words(string line, ref string words[$]);
    int  start;
    bit  comment;
    byte character;
    words.delete();
    start   = -1;
    comment = 1'b0;
    for (int index = 0; index <= line.len(); index++) begin
      character = (index < line.len() && !comment) ? line.getc(index) : CHAR_SPACE;
      if (character == CHAR_HASH) begin
        comment   = 1'b1;
        character = CHAR_SPACE;
      end
      if (character == CHAR_SPACE || character == CHAR_TAB || character == CHAR_NEWLINE ||
          character == CHAR_RETURN) begin
        if (start >= 0) words.push_back(line.substr(start, index - 1));
        start = -1;
      end else if (start < 0) begin
        start = index;
      end
    end
  endfunction

  // Word `index` of a list of names, or "?" past its end
  function automatic string word_of(string line, int index);
    string words[$];
    split_words(line, words);
    if (index < 0 || index >= words.size()) return "?";
    return words[index];
  endfunction

endpackage
