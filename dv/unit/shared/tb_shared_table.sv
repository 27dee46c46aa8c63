// ============================================================================
// tb_shared_table.sv : table reader bench against an entry-level table model
// ============================================================================

// UNUSEDSIGNAL is waived, because task arguments are plain integers, wider
// than the ports they drive.
/* verilator lint_off UNUSEDSIGNAL */

module tb_shared_table
  import tb_shared_pkg::*;
#(
    parameter int BIN_W = 12
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int BINS = 1 << BIN_W;
  localparam int BEAT_W = BIN_W - 2;
  localparam int BEATS = 1 << BEAT_W;
  localparam int LANES = 4;
  localparam int LATENCY = 5;
  localparam int ENTRIES = 1024;
  localparam int SW_WORDS = ENTRIES / 2;
  localparam int SW_LATENCY = 3;

  logic                      bank_active;
  logic                      stream_start;
  logic   [ BIN_W-1:0]       stream_origin;
  logic   [       1:0]       stream_step_log2;
  logic   [BEAT_W-1:0]       stream_first_beat;
  logic                      stream_stop;
  logic                      stream_valid;
  logic   [ LANES-1:0][15:0] stream_value;
  logic                      sw_req;
  logic                      sw_we;
  logic   [       8:0]       sw_addr;
  logic   [      31:0]       sw_wdata;
  logic                      sw_ack;
  logic   [      31:0]       sw_rdata;

  // Bank and stream model
  int                        table_model       [2][ENTRIES];
  longint                    cycle;
  bit                        model_running;
  longint                    model_start;
  int                        model_origin;
  int                        model_step;
  int                        model_first_beat;
  int                        model_bank;
  int                        model_beats;
  int                        bench_errors;

  slr_table_rd #(
      .BIN_W(BIN_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_active      (bank_active),
      .stream_start     (stream_start),
      .stream_origin    (stream_origin),
      .stream_step_log2 (stream_step_log2),
      .stream_first_beat(stream_first_beat),
      .stream_stop      (stream_stop),
      .stream_valid     (stream_valid),
      .stream_value     (stream_value),
      .sw_req           (sw_req),
      .sw_we            (sw_we),
      .sw_addr          (sw_addr),
      .sw_wdata         (sw_wdata),
      .sw_ack           (sw_ack),
      .sw_rdata         (sw_rdata)
  );

  // Checker failures count as errors
  assign errors = bench_errors + int'(u_dut.u_slr_table_rd_chk.failures);

  // ----------------------------------------------------------------------------
  // Reference
  // ----------------------------------------------------------------------------

  // Value of one bin
  function automatic int model_value(int bank, int bin, int origin, int step);
    int distance;
    int index;
    int fraction;
    int entry0;
    int entry1;
    distance = bin - origin;
    if (distance < 0) begin
      distance = 0;
    end
    index    = distance >> step;
    fraction = distance & ((1 << step) - 1);
    entry0   = table_model[bank][(index > ENTRIES - 1) ? ENTRIES - 1 : index];
    entry1   = table_model[bank][(index + 1 > ENTRIES - 1) ? ENTRIES - 1 : index + 1];
    return entry0 + (((entry1 - entry0) * fraction) >>> step);
  endfunction

  // ----------------------------------------------------------------------------
  // Software port
  // ----------------------------------------------------------------------------

  task automatic sw_access(bit write, int address, logic [31:0] wdata);
    int          bank;
    int          waited;
    logic [31:0] expected;
    bank     = bank_active ? 0 : 1;
    expected = {16'(table_model[bank][2*address+1]), 16'(table_model[bank][2*address])};
    sw_req   = 1'b1;
    sw_we    = write;
    sw_addr  = 9'(address);
    sw_wdata = wdata;
    waited   = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!sw_ack);
    @(negedge clk);
    sw_req = 1'b0;
    checks++;
    if (waited != SW_LATENCY) begin
      $error("table %0d: software access took %0d cycles", BIN_W, waited);
      bench_errors++;
    end
    // A write returns the word as it was before the write. Words never
    // written are unknown and skipped.
    if (table_model[bank][2*address] >= 0 && table_model[bank][2*address+1] >= 0
        && sw_rdata !== expected) begin
      $error("table %0d: bank %0d word %0d read %h, expected %h", BIN_W, bank, address, sw_rdata,
             expected);
      bench_errors++;
    end
    if (write) begin
      table_model[bank][2*address]   = int'(wdata[15:0]);
      table_model[bank][2*address+1] = int'(wdata[31:16]);
    end
  endtask

  // Fill, rewrite and read back
  task automatic sw_fill(int pattern);
    for (int address = 0; address < SW_WORDS; address++) begin
      logic [31:0] wdata;
      wdata = $urandom;
      // Full-scale steps between entries
      if (pattern == 1 && address >= 40 && address < 60) begin
        wdata = (address % 2 == 0) ? 32'hffff_0000 : 32'h0000_ffff;
      end
      if (address == SW_WORDS - 1) begin
        wdata[31:16] = 16'(pattern * 1000 + 777);
      end
      sw_access(1'b1, address, wdata);
      if ($urandom_range(7, 0) == 0) begin
        @(negedge clk);
      end
    end
    for (int i = 0; i < 200; i++) begin
      sw_access(1'b1, $urandom_range(SW_WORDS - 1, 0), $urandom);
    end
    for (int address = 0; address < SW_WORDS; address++) begin
      sw_access(1'b0, address, $urandom);
    end
  endtask

  // ----------------------------------------------------------------------------
  // Stream
  // ----------------------------------------------------------------------------

  task automatic stream_begin(int origin, int step, int first_beat);
    stream_start      = 1'b1;
    stream_origin     = BIN_W'(origin);
    stream_step_log2  = 2'(step);
    stream_first_beat = BEAT_W'(first_beat);
    @(negedge clk);
    stream_start = 1'b0;
  endtask

  task automatic stream_end();
    stream_stop = 1'b1;
    @(negedge clk);
    stream_stop = 1'b0;
  endtask

  // Stop with the last beat
  task automatic run_stream(int origin, int step, int first_beat, int beats);
    stream_begin(origin, step, first_beat);
    repeat (LATENCY + beats - 2) @(negedge clk);
    stream_end();
    checks++;
    if (model_beats != beats) begin
      $error("table %0d: stream origin %0d step %0d beat %0d gave %0d beats, expected %0d", BIN_W,
             origin, step, first_beat, model_beats, beats);
      bench_errors++;
    end
    repeat ($urandom_range(3, 0)) @(negedge clk);
  endtask

  task automatic stream_suite();
    int origins[] = '{0, 1, 2, 3, 5, 6, 7, 9, 130, 1001, BINS / 2 - 1, BINS - 1, 0};
    for (int step = 0; step < 4; step++) begin
      foreach (origins[i]) begin
        int origin;
        origin = (i == origins.size() - 1) ? $urandom_range(BINS - 1, 0) : origins[i];
        run_stream(origin, step, 0, $urandom_range(40, 3));
        run_stream(origin, step, (origin / 4 > 0) ? origin / 4 - 1 : 0, $urandom_range(40, 1));
        run_stream(origin, step, $urandom_range(BEATS - 1, 0), $urandom_range(40, 1));
      end

      // Whole gate
      run_stream($urandom_range(7, 0), step, 0, BEATS);

      // Past the last beat
      run_stream(13, step, BEATS - 4, 12);
    end

    // Restart in mid-stream
    stream_begin(6, 0, 0);
    repeat (10) @(negedge clk);
    run_stream(3, 1, 100, 20);

    // Stop before the first beat
    stream_begin(1, 2, 5);
    repeat (2) @(negedge clk);
    stream_end();

    // Start beside a stop
    stream_stop = 1'b1;
    stream_begin(7, 3, 7);
    stream_stop = 1'b0;
    repeat (LATENCY + 2) @(negedge clk);
    stream_end();
    checks++;
    if (model_beats != 4) begin
      $error("table %0d: start with stop gave %0d beats, expected 4", BIN_W, model_beats);
      bench_errors++;
    end

    // Stop while idle
    stream_end();
    repeat (LATENCY + 2) @(negedge clk);
  endtask

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------

  initial begin
    bank_active       = 1'b0;
    stream_start      = 1'b0;
    stream_origin     = '0;
    stream_step_log2  = '0;
    stream_first_beat = '0;
    stream_stop       = 1'b0;
    sw_req            = 1'b0;
    sw_we             = 1'b0;
    sw_addr           = '0;
    sw_wdata          = '0;
    done              = 1'b0;

    // Banks start unwritten
    for (int bank = 0; bank < 2; bank++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        table_model[bank][entry] = -1;
      end
    end
    wait (rst_n);
    @(negedge clk);

    // Load bank 1
    sw_fill(1);

    // Stream bank 1, load bank 0
    bank_active = 1'b1;
    @(negedge clk);
    fork
      stream_suite();
      sw_fill(2);
    join

    // Stream bank 0, load bank 1
    bank_active = 1'b0;
    @(negedge clk);
    fork
      begin
        run_stream(2, 0, 0, BEATS);
        run_stream(5, 1, 3, 300);
        run_stream(BINS - 2, 3, BEATS - 24, 30);
      end
      sw_fill(3);
    join

    done = 1'b1;
  end

  // ----------------------------------------------------------------------------
  // Stream checking
  // ----------------------------------------------------------------------------

  initial begin
    bench_errors  = 0;
    checks        = 0;
    cycle         = 0;
    model_running = 1'b0;
    model_beats   = 0;
  end

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        bit expect_valid;
        cycle++;
        expect_valid = model_running && (cycle - model_start >= longint'(LATENCY));
        if (stream_valid !== expect_valid) begin
          $error("table %0d: stream_valid %b at %0d, expected %b", BIN_W, stream_valid, cycle,
                 expect_valid);
          bench_errors++;
        end else if (expect_valid) begin
          int beat;
          beat = int'(longint'(model_first_beat) + cycle - model_start - longint'(LATENCY));
          if (beat > BEATS - 1) begin
            beat = BEATS - 1;
          end
          model_beats++;
          for (int lane = 0; lane < LANES; lane++) begin
            int expected;
            expected = model_value(model_bank, 4 * beat + lane, model_origin, model_step);
            checks++;
            if (stream_value[lane] !== 16'(expected)) begin
              $error("table %0d: bin %0d (origin %0d step %0d) gave %0d, expected %0d", BIN_W,
                     4 * beat + lane, model_origin, 1 << model_step, stream_value[lane], expected);
              bench_errors++;
            end
          end
        end

        if (stream_start) begin
          model_running    = 1'b1;
          model_start      = cycle;
          model_origin     = int'(stream_origin);
          model_step       = int'(stream_step_log2);
          model_first_beat = int'(stream_first_beat);
          model_bank       = int'(bank_active);
          model_beats      = 0;
        end else if (stream_stop) begin
          model_running = 1'b0;
        end
      end
    end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
