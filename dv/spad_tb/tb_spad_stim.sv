// ============================================================================
// tb_spad_stim.sv : case runner and directed tests of the SPAD testbench
// ============================================================================

`include "tb_macros.svh"

// Parsed numbers and the beat helpers of the tests use only some of their bits.
/* verilator lint_off UNUSEDSIGNAL */

module tb_spad_stim
  import slr_spad_pkg::*;
  import tb_common_pkg::*;
  import tb_spad_pkg::*;
(
  input  logic                          clk,
  input  longint                        cycle,

  output logic                          done,
  input  int                            beats_received,
  input  int                            beats_expected,

  output logic                          rst_n,
  output logic                          tdc_shot_start,
  output logic                          tdc_shot_end,
  output logic [BEAMS-1:0]              tdc_event_valid,
  output logic [BEAMS-1:0][CODE_W-1:0]  tdc_event_code,
  output logic [TOD_W-1:0]              tod_time,

  input  logic                          m_hist_tvalid,
  output logic                          m_hist_tready,

  tb_axil_if                            axil
);

  string test_name;
  string folder;
  bit    case_mode;

  // --------------------------------------------------------------------------
  // Drives
  // --------------------------------------------------------------------------
  // Tasks set the inputs of the next cycle here, and one process applies them
  // one time unit after each rising edge, so the order in which tasks run
  // within a time step never matters.
  typedef struct packed {
    logic                         rst_n;
    logic                         shot_start;
    logic                         shot_end;
    logic [BEAMS-1:0]             event_valid;
    logic [BEAMS-1:0][CODE_W-1:0] event_code;
    logic [TOD_W-1:0]             tod;
  } drive_t;

  drive_t      drive;
  int          ready_percent;
  int unsigned random_state;

  function automatic void apply_drive();
    rst_n           = drive.rst_n;
    tdc_shot_start  = drive.shot_start;
    tdc_shot_end    = drive.shot_end;
    tdc_event_valid = drive.event_valid;
    tdc_event_code  = drive.event_code;
    tod_time        = drive.tod;
    random_state    = next_random(random_state);
    if (ready_percent >= 100) begin
      m_hist_tready = 1'b1;
    end else if (ready_percent <= 0) begin
      m_hist_tready = 1'b0;
    end else begin
      m_hist_tready = (random_state % 100) < ready_percent;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycles
  // --------------------------------------------------------------------------
  // Every task starts and ends just after a rising edge: `cycle` is the cycle
  // that has just ended, and the drives set now land in cycle + 1.
  task automatic next_cycle();
    @(posedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) next_cycle();
  endtask

  function automatic void bus_quiet();
    drive.shot_start  = 1'b0;
    drive.shot_end    = 1'b0;
    drive.event_valid = '0;
    drive.event_code  = '0;
  endfunction

  function automatic void extend_deadline(longint cycles);
    push_deadline(cycle + cycles);
  endfunction

  // --------------------------------------------------------------------------
  // Event bus
  // --------------------------------------------------------------------------
  logic [TOD_W-1:0] tod_base;
  longint           tod_count;
  longint           last_end_cycle;

  // One bus cycle; tod_time counts the bus and idle cycles before it
  task automatic bus_cycle(input logic start, input logic stop, input logic [BEAMS-1:0] valid,
                           input logic [BEAMS-1:0][CODE_W-1:0] code);
    drive.rst_n       = 1'b1;
    drive.shot_start  = start;
    drive.shot_end    = stop;
    drive.event_valid = valid;
    drive.event_code  = code;
    drive.tod         = tod_base + TOD_W'(tod_count);
    extend_deadline(1);
    next_cycle();
    tod_count++;
    if (stop) last_end_cycle = cycle;
    bus_quiet();
  endtask

  task automatic bus_idle(input longint count);
    for (longint i = 0; i < count; i++) bus_cycle(1'b0, 1'b0, '0, '0);
  endtask

  // Drops rst_n for the given number of cycles. Every port output that
  // section 3 names must be low from the next rising edge on.
  task automatic apply_reset(input longint count);
    extend_deadline(count);
    bus_quiet();
    axil.idle();
    drive.rst_n = 1'b0;
    for (longint i = 0; i < count; i++) begin
      next_cycle();
      if (!axil.quiet() || m_hist_tvalid !== 1'b0) begin
        `TB_ERROR(("cycle %0d: a ready or valid is not low in reset (awready %0b wready %0b arready %0b bvalid %0b rvalid %0b tvalid %0b)",
                   cycle, axil.awready, axil.wready, axil.arready, axil.bvalid, axil.rvalid,
                   m_hist_tvalid))
      end
    end
    drive.rst_n = 1'b1;
  endtask

  // Waits in idle cycles that do not advance tod_time
  task automatic wait_beats(input longint count, input longint limit, input string what,
                            output bit met);
    longint start;
    start = cycle;
    extend_deadline(limit);
    met = 1'b1;
    while (longint'(beats_received) < count) begin
      if (cycle - start >= limit) begin
        `TB_ERROR(("cycle %0d: %s: %0d of %0d beats after %0d cycles", cycle, what,
                   beats_received, count, limit))
        met = 1'b0;
        return;
      end
      next_cycle();
    end
  endtask

  // --------------------------------------------------------------------------
  // Case runner
  // --------------------------------------------------------------------------
  function automatic bit read_meta();
    int           file;
    int           line_number;
    string        line;
    string        words[$];
    logic [255:0] value;
    longint       number;
    bit           seen_build;
    bit           seen_beams;
    bit           seen_tod;

    seen_build  = 1'b0;
    seen_beams  = 1'b0;
    seen_tod    = 1'b0;
    line_number = 0;
    file = $fopen({folder, "/meta.txt"}, "r");
    if (file == 0) begin
      `TB_ERROR(("cannot open %s/meta.txt", folder))
      return 1'b0;
    end
    while ($fgets(line, file) > 0) begin
      line_number++;
      split_words(line, words);
      if (words.size() < 2) continue;
      case (words[0])
        "build": begin
          seen_build = 1'b1;
          if (words[1] != BUILD_NAME) begin
            `TB_ERROR(("meta.txt:%0d: case is for build '%s', this build is '%s'",
                       line_number, words[1], BUILD_NAME))
          end
        end
        "beams": begin
          seen_beams = 1'b1;
          if (!parse_decimal(words[1], number) || number != longint'(BEAMS)) begin
            `TB_ERROR(("meta.txt:%0d: case has '%s' beams, this build %0d", line_number,
                       words[1], BEAMS))
          end
        end
        "tod_base": begin
          seen_tod = parse_hex(words[1], value) && words[1].len() <= 16;
          tod_base = TOD_W'(value);
          if (!seen_tod) `TB_ERROR(("meta.txt:%0d: bad tod_base '%s'", line_number, words[1]))
        end
        default: ;
      endcase
    end
    $fclose(file);
    if (!seen_build) `TB_ERROR(("meta.txt: no build line"))
    if (!seen_beams) `TB_ERROR(("meta.txt: no beams line"))
    if (!seen_tod) `TB_ERROR(("meta.txt: no tod_base line"))
    return seen_build && seen_beams && seen_tod;
  endfunction

  // Checks the word count of a command and reads its numbers
  function automatic bit numbers(const ref string words[$], input int least, input int most,
                                 input bit hex, output logic [255:0] values[8]);
    longint decimal;
    foreach (values[i]) values[i] = '0;
    if (words.size() - 1 < least || words.size() - 1 > most) return 1'b0;
    for (int i = 1; i < words.size(); i++) begin
      if (hex) begin
        if (!parse_hex(words[i], values[i-1])) return 1'b0;
      end else begin
        if (!parse_decimal(words[i], decimal)) return 1'b0;
        values[i-1] = 256'(decimal);
      end
    end
    return 1'b1;
  endfunction

  task automatic run_case();
    int                           file;
    int                           line_number;
    string                        line;
    string                        words[$];
    logic [255:0]                 values[8];
    logic [255:0]                 value;
    logic [BEAMS-1:0][CODE_W-1:0] codes;
    bit                           stop;
    bit                           ended;
    bit                           met;
    longint                       count;
    longint                       limit;
    longint                       start;
    longint                       header_cycle;

    if (!read_meta()) return;
    file = $fopen({folder, "/stim.txt"}, "r");
    if (file == 0) begin
      `TB_ERROR(("cannot open %s/stim.txt", folder))
      return;
    end
    $display("case %s: build %s, %0d beams, tod_base 0x%0h, %0d expected beats", folder,
             BUILD_NAME, BEAMS, tod_base, beats_expected);

    stop        = 1'b0;
    ended       = 1'b0;
    line_number = 0;
    while (!stop && $fgets(line, file) > 0) begin
      line_number++;
      split_words(line, words);
      if (words.size() == 0) continue;
      if (words[0] != "reset") drive.rst_n = 1'b1;
      case (words[0])
        "reset": begin
          if (!numbers(words, 1, 1, 1'b0, values) || values[0] < 1) begin
            `TB_ERROR(("stim.txt:%0d: bad reset line '%s'", line_number, line))
            stop = 1'b1;
          end else begin
            apply_reset(longint'(values[0]));
          end
        end
        "idle": begin
          if (!numbers(words, 1, 1, 1'b0, values)) begin
            `TB_ERROR(("stim.txt:%0d: bad idle line '%s'", line_number, line))
            stop = 1'b1;
          end else begin
            bus_idle(longint'(values[0]));
          end
        end
        "bus": begin
          if (words.size() != 4 + BEAMS || !(words[1] == "0" || words[1] == "1") ||
              !(words[2] == "0" || words[2] == "1") || !parse_hex(words[3], value) ||
              (value >> BEAMS) != 0) begin
            `TB_ERROR(("stim.txt:%0d: bad bus line '%s'", line_number, line))
            stop = 1'b1;
          end else begin
            logic [BEAMS-1:0] valid;
            valid = BEAMS'(value);
            for (int b = 0; b < BEAMS; b++) begin
              if (!parse_hex(words[4+b], value) || (value >> CODE_W) != 0) begin
                `TB_ERROR(("stim.txt:%0d: bad code '%s' of beam %0d", line_number,
                           words[4+b], b))
                stop = 1'b1;
              end
              codes[b] = CODE_W'(value);
            end
            if (!stop) bus_cycle(words[1] == "1", words[2] == "1", valid, codes);
          end
        end
        "write": begin
          if (!numbers(words, 3, 4, 1'b1, values) || values[0] >> ADDR_W != 0 ||
              values[1] >> DATA_W != 0 || !(values[2] == 0 || values[2] == 2) ||
              (words.size() == 5 && values[3] >> STRB_W != 0)) begin
            `TB_ERROR(("stim.txt:%0d: bad write line '%s'", line_number, line))
            stop = 1'b1;
          end else begin
            axil.write(ADDR_W'(values[0]), DATA_W'(values[1]),
                       (words.size() == 5) ? STRB_W'(values[3]) : '1, 2'(values[2]),
                       $sformatf("stim.txt:%0d", line_number));
          end
        end
        "read": begin
          if (!numbers(words, 4, 4, 1'b1, values) || values[0] >> ADDR_W != 0 ||
              values[1] >> DATA_W != 0 || values[2] >> DATA_W != 0 || values[2] == 0 ||
              !(values[3] == 0 || values[3] == 2)) begin
            `TB_ERROR(("stim.txt:%0d: bad read line '%s'", line_number, line))
            stop = 1'b1;
          end else begin
            axil.check_read(ADDR_W'(values[0]), DATA_W'(values[1]),
                            $sformatf("stim.txt:%0d", line_number), DATA_W'(values[2]),
                            2'(values[3]));
          end
        end
        "ready": begin
          if (!numbers(words, 1, 1, 1'b0, values) || values[0] > 100) begin
            `TB_ERROR(("stim.txt:%0d: bad ready line '%s'", line_number, line))
            stop = 1'b1;
          end else begin
            ready_percent = int'(values[0]);
          end
        end
        "drain": begin
          if (!numbers(words, 2, 2, 1'b0, values)) begin
            `TB_ERROR(("stim.txt:%0d: bad drain line '%s'", line_number, line))
            stop = 1'b1;
          end else begin
            wait_beats(longint'(values[0]), longint'(values[1]),
                       $sformatf("stim.txt:%0d drain", line_number), met);
            stop = !met;
          end
        end
        "latency": begin
          if (!numbers(words, 1, 1, 1'b0, values) || last_end_cycle < 0) begin
            `TB_ERROR(("stim.txt:%0d: bad latency line '%s', or no shot end before it",
                       line_number, line))
            stop = 1'b1;
          end else begin
            limit = longint'(values[0]);
            extend_deadline(limit);
            header_cycle = tb_spad.u_beats.header_after(last_end_cycle);
            while (header_cycle < 0 && cycle - last_end_cycle <= limit) begin
              next_cycle();
              header_cycle = tb_spad.u_beats.header_after(last_end_cycle);
            end
            if (header_cycle < 0 || header_cycle - last_end_cycle > limit) begin
              `TB_ERROR(("stim.txt:%0d: no header within %0d cycles of the shot end in cycle %0d (first header after it: %0d)",
                         line_number, limit, last_end_cycle, header_cycle))
              stop = header_cycle < 0;
            end else begin
              $display("stim.txt:%0d: header in cycle %0d, %0d cycles after the shot end",
                       line_number, header_cycle, header_cycle - last_end_cycle);
            end
          end
        end
        "end": begin
          if (!numbers(words, 1, 1, 1'b0, values)) begin
            `TB_ERROR(("stim.txt:%0d: bad end line '%s'", line_number, line))
            stop = 1'b1;
          end else begin
            wait_beats(longint'(beats_expected), longint'(values[0]),
                       $sformatf("stim.txt:%0d end", line_number), met);
            if (met) begin
              count = longint'(beats_received);
              start = cycle;
              extend_deadline(QUIET_CYCLES);
              wait_cycles(int'(QUIET_CYCLES));
              if (longint'(beats_received) != count) begin
                `TB_ERROR(("stim.txt:%0d end: %0d more beats in the %0d cycles from cycle %0d",
                           line_number, longint'(beats_received) - count, QUIET_CYCLES,
                           start))
              end
            end
            stop  = !met;
            ended = 1'b1;
          end
        end
        default: begin
          `TB_ERROR(("stim.txt:%0d: unknown command '%s'", line_number, words[0]))
          stop = 1'b1;
        end
      endcase
    end
    $fclose(file);
    if (!ended) `TB_ERROR(("stim.txt: no end line, or the run stopped before it"))
  endtask

  // --------------------------------------------------------------------------
  // Directed tests
  // --------------------------------------------------------------------------
`include "tests/test_spad_regs.svh"
`include "tests/test_spad_reset.svh"
`include "tests/test_spad_drops.svh"
`include "tests/test_spad_axil.svh"

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    case_mode         = $value$plusargs("case=%s", folder);
    done              = 1'b0;
    deadline          = COMMAND_SLACK;
    command_deadlines = 1'b1;
    command_slack     = COMMAND_SLACK;
    tod_base       = '0;
    tod_count      = 0;
    last_end_cycle = -1;
    ready_percent  = 100;
    random_state   = $urandom;
    if (random_state == 0) random_state = 32'h1;
    drive          = '0;
    drive.rst_n    = 1'b1;
    apply_drive();

    // A falling edge after time 0 starts the asynchronous reset in every
    // simulator, whatever the start state. It holds until the first command.
    #1;
    drive.rst_n = 1'b0;
    apply_drive();
    next_cycle();

    if (case_mode) begin
      run_case();
    end else if ($value$plusargs("test=%s", test_name)) begin
      run_test(test_name);
    end
    done = 1'b1;
  end

  initial begin
    #1;
    forever begin
      @(posedge clk);
      #1 apply_drive();
    end
  end

endmodule
