// ============================================================================
// tb_case.sv : drives one model case folder into the ports
// ============================================================================

`include "tb_macros.svh"

module tb_case
  import tb_common_pkg::*;
  import tb_pkg::*;
(
  input  logic                  clk,
  input  longint                cycle,

  output logic                  active,
  output logic                  done,
  output longint                cycle_limit,

  output logic                  rst_n,
  output adc_data_t             adc_data,
  output logic [CHANNELS-1:0]   adc_valid,
  output logic [CHANNELS-1:0]   adc_trigger,
  output t0_data_t              t0_data,
  output logic                  t0_valid,
  output logic [TOD_W-1:0]      tod_time,
  output logic                  s_nav_tvalid,
  output logic [NAV_W-1:0]      s_nav_tdata,
  output logic                  m_rec_tready,

  output logic [ADDR_W-1:0]     s_axil_awaddr,
  output logic                  s_axil_awvalid,
  input  logic                  s_axil_awready,
  output logic [DATA_W-1:0]     s_axil_wdata,
  output logic [STRB_W-1:0]     s_axil_wstrb,
  output logic                  s_axil_wvalid,
  input  logic                  s_axil_wready,
  input  logic [1:0]            s_axil_bresp,
  input  logic                  s_axil_bvalid,
  output logic                  s_axil_bready,
  output logic [ADDR_W-1:0]     s_axil_araddr,
  output logic                  s_axil_arvalid,
  input  logic                  s_axil_arready,
  input  logic [DATA_W-1:0]     s_axil_rdata,
  input  logic [1:0]            s_axil_rresp,
  input  logic                  s_axil_rvalid,
  output logic                  s_axil_rready
);

  // --------------------------------------------------------------------------
  // Case contents
  // --------------------------------------------------------------------------
  // Every field of axil.txt is hex, the cycle included. Clear to read the
  // cycle as decimal.
  localparam bit AXIL_CYCLE_HEX = 1'b1;

  typedef struct {
    longint            first;
    longint            last;
  } window_t;

  typedef struct {
    longint            first;
    logic [NAV_W-1:0]  data;
    longint            taken;
    int                line;
  } nav_beat_t;

  typedef struct {
    longint            cycle;
    bit                write;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] mask;
    logic [STRB_W-1:0] strb;
    logic [1:0]        resp;
    int                line;
  } operation_t;

  string             folder;
  longint            case_cycles;
  logic [TOD_W-1:0]  tod_base;
  int                idle_value;
  int                tready_percent;
  int unsigned       tready_seed;
  window_t           stalls      [$];
  window_t           resets      [$];
  operation_t        operations  [$];
  nav_beat_t         nav_beats   [$];
  stim_t             stim_memory [STIM_DEPTH];
  stim_t             idle_word;

  // --------------------------------------------------------------------------
  // File readers
  // --------------------------------------------------------------------------
  function automatic bit comment_or_blank(string line);
    string word;
    if ($sscanf(line, "%s", word) != 1) return 1'b1;
    return word.substr(0, 0) == "#" || (word.len() >= 2 && word.substr(0, 1) == "//");
  endfunction

  function automatic void read_case_file();
    int     file;
    int     line_number;
    string  line;
    string  key;
    string  text;
    longint first;
    longint second;
    bit     seen_build;
    bit     seen_cycles;
    bit     seen_tod;
    bit     seen_idle;
    bit     seen_tready;

    seen_build     = 1'b0;
    seen_cycles    = 1'b0;
    seen_tod       = 1'b0;
    seen_idle      = 1'b0;
    seen_tready    = 1'b0;
    tready_percent = 0;
    tready_seed    = 1;
    line_number    = 0;
    file = $fopen({folder, "/case.txt"}, "r");
    if (file == 0) begin
      `TB_ERROR(("cannot open %s/case.txt", folder))
      return;
    end
    while ($fgets(line, file) > 0) begin
      line_number++;
      if (comment_or_blank(line)) continue;
      void'($sscanf(line, "%s", key));
      case (key)
        "build": begin
          if ($sscanf(line, "%s %s", key, text) != 2) text = "";
          seen_build = 1'b1;
          if (text != BUILD_NAME) begin
            `TB_ERROR(("case.txt:%0d: case is for build '%s', this build is '%s'",
                       line_number, text, BUILD_NAME))
          end
        end
        "cycles": begin
          seen_cycles = $sscanf(line, "%s %d", key, case_cycles) == 2;
          if (!seen_cycles || case_cycles <= 0) begin
            `TB_ERROR(("case.txt:%0d: bad cycles line", line_number))
          end
        end
        "tod_base": begin
          seen_tod = $sscanf(line, "%s %h", key, tod_base) == 2;
          if (!seen_tod) `TB_ERROR(("case.txt:%0d: bad tod_base line", line_number))
        end
        "idle": begin
          seen_idle = $sscanf(line, "%s %d", key, idle_value) == 2;
          if (!seen_idle || idle_value < 0 || idle_value > 4095) begin
            `TB_ERROR(("case.txt:%0d: bad idle line", line_number))
          end
        end
        "tready_random": begin
          if ($sscanf(line, "%s %d %d", key, first, second) != 3 || first < 0 || first > 100) begin
            `TB_ERROR(("case.txt:%0d: bad tready_random line", line_number))
          end
          tready_percent = int'(first);
          tready_seed    = 32'(second);
          seen_tready    = 1'b1;
        end
        "stall": begin
          if ($sscanf(line, "%s %d %d", key, first, second) != 3 || second < first) begin
            `TB_ERROR(("case.txt:%0d: bad stall line", line_number))
          end
          stalls.push_back('{first: first, last: second});
        end
        "reset": begin
          if ($sscanf(line, "%s %d %d", key, first, second) != 3 || first < 0 || second < 1) begin
            `TB_ERROR(("case.txt:%0d: bad reset line", line_number))
          end
          resets.push_back('{first: first, last: first + second - 1});
        end
        default: `TB_ERROR(("case.txt:%0d: unknown key '%s'", line_number, key))
      endcase
    end
    $fclose(file);
    if (!seen_build) `TB_ERROR(("case.txt: no build line"))
    if (!seen_cycles) `TB_ERROR(("case.txt: no cycles line"))
    if (!seen_tod) `TB_ERROR(("case.txt: no tod_base line"))
    if (!seen_idle) `TB_ERROR(("case.txt: no idle line"))
    // A run may add random back-pressure to a case that has none, as long as
    // no stall or reset makes the record flow depend on it
    if (!seen_tready && stalls.size() == 0 && resets.size() == 0 &&
        $value$plusargs("tready_random=%d", tready_percent)) begin
      if (tready_percent < 0 || tready_percent > 100) begin
        `TB_ERROR(("+tready_random=%0d is not a percentage", tready_percent))
      end
    end
    if (case_cycles > longint'(STIM_DEPTH)) begin
      `TB_ERROR(("case.txt: %0d cycles exceed the stimulus memory of %0d words", case_cycles,
                 STIM_DEPTH))
    end
  endfunction

  function automatic void read_stimulus();
    int file;
    idle_word          = '0;
    idle_word.valid    = '1;
    idle_word.t0_valid = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int i = 0; i < BEAT; i++) idle_word.adc_data[c][i] = SAMPLE_W'(idle_value);
    end
    foreach (stim_memory[index]) stim_memory[index] = idle_word;
    file = $fopen({folder, "/stim.hex"}, "r");
    if (file == 0) begin
      `TB_ERROR(("cannot open %s/stim.hex", folder))
      return;
    end
    $fclose(file);
    $readmemh({folder, "/stim.hex"}, stim_memory);
  endfunction

  function automatic void read_operations();
    int         file;
    int         line_number;
    int         fields;
    string      line;
    string      kind;
    operation_t operation;
    longint     previous;
    bit         previous_write;

    previous       = -1;
    previous_write = 1'b0;
    line_number = 0;
    file = $fopen({folder, "/axil.txt"}, "r");
    if (file == 0) begin
      `TB_ERROR(("cannot open %s/axil.txt", folder))
      return;
    end
    while ($fgets(line, file) > 0) begin
      line_number++;
      if (comment_or_blank(line)) continue;
      operation      = '{default: 0};
      operation.line = line_number;
      if (AXIL_CYCLE_HEX) begin
        fields = $sscanf(line, "%h %s %h %h %h %h", operation.cycle, kind, operation.addr,
                         operation.data, operation.mask, operation.resp);
      end else begin
        fields = $sscanf(line, "%d %s %h %h %h %h", operation.cycle, kind, operation.addr,
                         operation.data, operation.mask, operation.resp);
      end
      operation.write = kind == "W";
      operation.strb  = STRB_W'(operation.mask);
      if (fields != 6 || !(kind == "W" || kind == "R")) begin
        `TB_ERROR(("axil.txt:%0d: cannot read '%s'", line_number, line))
        continue;
      end
      // A read and a write may share a cycle, because AR and AW/W are
      // separate channels
      if (operation.cycle < previous || operation.cycle < 0 ||
          (operation.cycle == previous && operation.write == previous_write)) begin
        `TB_ERROR(("axil.txt:%0d: cycle %0d does not follow cycle %0d", line_number,
                   operation.cycle, previous))
      end
      if (!(operation.resp inside {RESP_OKAY, RESP_SLVERR})) begin
        `TB_ERROR(("axil.txt:%0d: response %0d is neither 0 nor 2", line_number,
                   operation.resp))
      end
      previous       = operation.cycle;
      previous_write = operation.write;
      operations.push_back(operation);
    end
    $fclose(file);
  endfunction

  // A case without nav.txt offers no beats
  function automatic void read_nav();
    int        file;
    int        line_number;
    string     line;
    nav_beat_t beat;
    longint    previous_first;
    longint    previous_taken;

    previous_first = -1;
    previous_taken = -1;
    line_number    = 0;
    file = $fopen({folder, "/nav.txt"}, "r");
    if (file == 0) return;
    while ($fgets(line, file) > 0) begin
      line_number++;
      if (comment_or_blank(line)) continue;
      beat      = '{default: 0};
      beat.line = line_number;
      if ($sscanf(line, "%d %h %d", beat.first, beat.data, beat.taken) != 3) begin
        `TB_ERROR(("nav.txt:%0d: cannot read '%s'", line_number, line))
        continue;
      end
      if (beat.first < previous_first || beat.taken <= previous_taken || beat.taken < beat.first) begin
        `TB_ERROR(("nav.txt:%0d: beat offered from %0d and taken in %0d is out of order",
                   line_number, beat.first, beat.taken))
      end
      previous_first = beat.first;
      previous_taken = beat.taken;
      nav_beats.push_back(beat);
    end
    $fclose(file);
  endfunction

  // --------------------------------------------------------------------------
  // Per-cycle rules
  // --------------------------------------------------------------------------
  function automatic bit in_windows(const ref window_t windows[$], longint at);
    foreach (windows[i]) begin
      if (at >= windows[i].first && at <= windows[i].last) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Initial reset, then the windows of the case
  function automatic logic reset_low(longint at);
    return (at <= -3) || in_windows(resets, at);
  endfunction

  function automatic stim_t stimulus(longint at);
    if (at < 0 || at >= longint'(STIM_DEPTH)) return idle_word;
    return stim_memory[int'(at)];
  endfunction

  // tb connects no s_nav_tready to this module, so the port is read at the top
  function automatic logic nav_ready();
    return tb.s_nav_tready;
  endfunction

  // Handshake of the current beat in cycle at, against the cycle in nav.txt
  function automatic void check_nav(longint at, ref int next_beat);
    nav_beat_t beat;
    if (next_beat >= nav_beats.size()) return;
    beat = nav_beats[next_beat];
    if (s_nav_tvalid === 1'b1 && nav_ready() === 1'b1) begin
      if (at != beat.taken) begin
        `TB_ERROR(("cycle %0d: nav.txt:%0d beat 0x%016h taken, expected in cycle %0d", at,
                   beat.line, beat.data, beat.taken))
      end
      next_beat++;
    end else if (at == beat.taken) begin
      `TB_ERROR(("cycle %0d: nav.txt:%0d beat 0x%016h not taken in its cycle (tvalid %0b, tready %0b)",
                 at, beat.line, beat.data, s_nav_tvalid, nav_ready()))
    end
  endfunction

  // The beat is held from its first cycle to its handshake, and not offered
  // while rst_n is low
  task automatic drive_nav(longint at, int next_beat);
    if (next_beat < nav_beats.size() && nav_beats[next_beat].first <= at && !reset_low(at)) begin
      s_nav_tvalid <= 1'b1;
      s_nav_tdata  <= nav_beats[next_beat].data;
    end else begin
      s_nav_tvalid <= 1'b0;
      s_nav_tdata  <= '0;
    end
  endtask

  task automatic drive_inputs(longint at, ref int unsigned random_state);
    stim_t word;
    word = stimulus(at);
    rst_n        <= !reset_low(at);
    adc_trigger  <= word.trigger;
    adc_valid    <= word.valid;
    t0_valid     <= word.t0_valid;
    t0_data      <= word.t0_data;
    adc_data     <= word.adc_data;
    tod_time     <= tod_base + TOD_W'(at);
    random_state  = next_random(random_state);
    m_rec_tready <= !in_windows(stalls, at) && (random_state % 100) >= tready_percent;
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    int unsigned random_state;
    int          next_operation;
    int          next_beat;
    bit          write_waiting;
    bit          read_waiting;
    bit          aw_taken;
    bit          w_taken;
    bit          ar_taken;
    bit          aw_due;
    bit          w_due;
    bit          ar_due;
    operation_t  write_op;
    operation_t  read_op;
    operation_t  due;
    longint      at;

    active         = $value$plusargs("case=%s", folder);
    done           = 1'b0;
    cycle_limit    = DIRECTED_LIMIT;
    rst_n          = 1'b1;
    adc_data       = '0;
    adc_valid      = '0;
    adc_trigger    = '0;
    t0_data        = '0;
    t0_valid       = 1'b0;
    tod_time       = '0;
    s_nav_tvalid   = 1'b0;
    s_nav_tdata    = '0;
    m_rec_tready   = 1'b1;
    s_axil_awaddr  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_araddr  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;

    if (active) begin
      read_case_file();
      read_stimulus();
      read_operations();
      read_nav();
      cycle_limit = case_cycles + CASE_MARGIN;
      // The run seed varies the back-pressure pattern around the case seed
      random_state = tready_seed ^ $urandom;
      if (random_state == 0) random_state = 32'h1;
      $display("case %s: %0d cycles, %0d register operations, %0d nav beats, tready low %0d%%, %0d stalls, %0d resets",
               folder, case_cycles, operations.size(), nav_beats.size(), tready_percent,
               stalls.size(), resets.size());

      // A falling edge after time 0 starts the asynchronous reset in every
      // simulator, whatever the initial state
      #1 rst_n = 1'b0;
      drive_inputs(FIRST_CYCLE, random_state);
      next_beat      = 0;
      drive_nav(FIRST_CYCLE, next_beat);
      next_operation = 0;
      write_waiting  = 1'b0;
      read_waiting   = 1'b0;
      aw_taken       = 1'b0;
      w_taken        = 1'b0;
      ar_taken       = 1'b0;
      write_op       = '{default: 0};
      read_op        = '{default: 0};

      forever begin
        @(posedge clk);
        at = cycle;

        // Handshakes and responses of this cycle. One write and one read
        // may be in flight together.
        if (write_waiting) begin
          if (s_axil_awvalid && s_axil_awready) aw_taken = 1'b1;
          if (s_axil_wvalid && s_axil_wready) w_taken = 1'b1;
          if (at == write_op.cycle && !(aw_taken && w_taken)) begin
            `TB_ERROR(("cycle %0d: axil.txt:%0d write to 0x%0h not taken in its cycle (awready %0b, wready %0b)",
                       at, write_op.line, write_op.addr, s_axil_awready, s_axil_wready))
          end
          if (s_axil_bvalid && s_axil_bready) begin
            if (!(aw_taken && w_taken)) begin
              `TB_ERROR(("cycle %0d: write response before the write was taken", at))
            end
            if (s_axil_bresp !== write_op.resp) begin
              `TB_ERROR(("cycle %0d: axil.txt:%0d write 0x%0h to 0x%0h answered %0d, expected %0d",
                         at, write_op.line, write_op.data, write_op.addr, s_axil_bresp,
                         write_op.resp))
            end
            write_waiting = 1'b0;
          end
        end
        if (read_waiting) begin
          if (s_axil_arvalid && s_axil_arready) ar_taken = 1'b1;
          if (at == read_op.cycle && !ar_taken) begin
            `TB_ERROR(("cycle %0d: axil.txt:%0d read of 0x%0h not taken in its cycle",
                       at, read_op.line, read_op.addr))
          end
          if (s_axil_rvalid && s_axil_rready) begin
            if (!ar_taken) `TB_ERROR(("cycle %0d: read response before the read was taken", at))
            if (s_axil_rresp !== read_op.resp) begin
              `TB_ERROR(("cycle %0d: axil.txt:%0d read of 0x%0h answered %0d, expected %0d",
                         at, read_op.line, read_op.addr, s_axil_rresp, read_op.resp))
            end
            if ((s_axil_rdata & read_op.mask) !== (read_op.data & read_op.mask)) begin
              `TB_ERROR(("cycle %0d: axil.txt:%0d read of 0x%0h gave 0x%08h, expected 0x%08h under mask 0x%08h",
                         at, read_op.line, read_op.addr, s_axil_rdata, read_op.data,
                         read_op.mask))
            end
            read_waiting = 1'b0;
          end
        end

        check_nav(at, next_beat);

        // Inputs of the next cycle
        drive_inputs(at + 1, random_state);
        drive_nav(at + 1, next_beat);
        while (next_operation < operations.size() && operations[next_operation].cycle == at + 1) begin
          due = operations[next_operation];
          if (due.write ? write_waiting : read_waiting) begin
            `TB_ERROR(("cycle %0d: axil.txt:%0d is due while axil.txt:%0d waits for its response",
                       at + 1, due.line, due.write ? write_op.line : read_op.line))
          end
          if (due.write) begin
            write_op      = due;
            write_waiting = 1'b1;
            aw_taken      = 1'b0;
            w_taken       = 1'b0;
          end else begin
            read_op      = due;
            read_waiting = 1'b1;
            ar_taken     = 1'b0;
          end
          next_operation++;
        end
        // While its valid is low a channel carries the inverse of its last
        // operation's address, data and strobes, as the register port master
        // of the directed tests does
        aw_due         = write_waiting && !aw_taken;
        w_due          = write_waiting && !w_taken;
        ar_due         = read_waiting && !ar_taken;
        s_axil_awaddr  <= aw_due ? write_op.addr : ~write_op.addr;
        s_axil_wdata   <= w_due ? write_op.data : ~write_op.data;
        s_axil_wstrb   <= w_due ? write_op.strb : ~write_op.strb;
        s_axil_araddr  <= ar_due ? read_op.addr : ~read_op.addr;
        s_axil_awvalid <= aw_due;
        s_axil_wvalid  <= w_due;
        s_axil_arvalid <= ar_due;

        if (at + 1 >= case_cycles && next_operation == operations.size() && !write_waiting &&
            !read_waiting) begin
          if (!done && next_beat < nav_beats.size()) begin
            `TB_ERROR(("cycle %0d: %0d nav beats not taken, the first from nav.txt:%0d", at,
                       nav_beats.size() - next_beat, nav_beats[next_beat].line))
          end
          done <= 1'b1;
        end
      end
    end
  end

endmodule
