// ============================================================================
// tb_accum_mon.sv : summed gates at the accumulator output
// ============================================================================

`include "tb_macros.svh"

module tb_accum_mon
  import slr_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        capture_accum_valid,
  input cap_beat_t   capture_accum_beat,
  input shot_desc_t  capture_accum_desc,
  input logic        accum_gain_valid,
  input acc_beat_t   accum_gain_beat,
  input acc_desc_t   accum_gain_desc,
  input logic        accum_regs_valid,
  input acc_result_t accum_regs_result
);

  localparam int unsigned LANES_PER_BEAT = CHANNELS * BEAT_SAMPLES;
  localparam int unsigned SUMS_W         = LANES_PER_BEAT * SUM_W;
  localparam int unsigned WORD_W         = SUMS_W + LANES_PER_BEAT;
  localparam int unsigned WORD_DIGITS    = WORD_W / 4;
  localparam int unsigned NOISE_ALL_W    = CHANNELS * NOISE_SUM_W;
  localparam int unsigned REPORT_LIMIT   = 8;

  typedef logic [WORD_W-1:0] sum_word_t;
  typedef logic [CHANNELS-1:0][NOISE_SUM_W-1:0] noise_sums_t;

  typedef struct {
    int               line;
    logic [SEQ_W-1:0] seq;
    int               k;
    int               shots;
    int               count;
    int               fraction;
    int               delay;
    bit               saturated;
    bit               optional;
    noise_sums_t      noise;
    int               first_word;
  } sum_record_t;

  typedef struct {
    bit          checked;
    sum_record_t record;
  } gate_end_t;

  // --------------------------------------------------------------------------
  // Cycle count as the testbench numbers it
  // --------------------------------------------------------------------------
  longint cycle = tb_pkg::FIRST_CYCLE;

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Expected sums
  // --------------------------------------------------------------------------
  string       path;
  bit          active;
  bit          required;
  int          delay_min;
  int          delay_max;
  int          delays_checked;
  sum_record_t records[$];
  sum_word_t   words[$];

  function automatic string trimmed(string line);
    int last;
    last = line.len() - 1;
    while (last >= 0 && (line[last] == "\n" || line[last] == "\r" || line[last] == " ")) last--;
    return line.substr(0, last);
  endfunction

  function automatic void read_sums();
    int          file;
    int          line_number;
    string       line;
    string       word;
    sum_record_t entry;
    sum_word_t   value;
    int          saturated;
    int          optional;
    logic [NOISE_ALL_W-1:0] noise;

    file = $fopen(path, "r");
    if (file == 0) begin
      if (required) `TB_ERROR(("accumulator sums: cannot open %s", path))
      return;
    end
    active      = 1'b1;
    line_number = 0;
    while ($fgets(line, file) > 0) begin
      line_number++;
      line = trimmed(line);
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word.substr(0, 0) == "#") continue;
      if (word == "record") begin
        if (records.size() > 0 && words.size() - records[$].first_word != int'(GATE_BEATS)) begin
          `TB_ERROR(("%s:%0d: record before %0d beats of the one above", path, line_number,
                     GATE_BEATS))
        end
        if ($sscanf(line, "record %d %d %d %d %d %d %d %d %h", entry.seq, entry.k, entry.shots,
                    entry.count, entry.fraction, entry.delay, saturated, optional,
                    noise) != 9) begin
          `TB_ERROR(("%s:%0d: bad record line", path, line_number))
          continue;
        end
        entry.line       = line_number;
        entry.saturated  = saturated != 0;
        entry.optional   = optional != 0;
        entry.noise      = noise;
        entry.first_word = words.size();
        records.push_back(entry);
      end else begin
        if (records.size() == 0 || line.len() != int'(WORD_DIGITS)
            || $sscanf(line, "%h", value) != 1) begin
          `TB_ERROR(("%s:%0d: beat of %0d digits, %0d expected", path, line_number, line.len(),
                     WORD_DIGITS))
          continue;
        end
        words.push_back(value);
      end
    end
    $fclose(file);
    if (records.size() > 0 && words.size() - records[$].first_word != int'(GATE_BEATS)) begin
      `TB_ERROR(("%s: last record has %0d beats, %0d expected", path,
                 words.size() - records[$].first_word, GATE_BEATS))
    end
    if (required && records.size() == 0) `TB_ERROR(("accumulator sums: %s holds no record", path))
  endfunction

  initial begin
    string folder;
    required = $test$plusargs("accum_sums");
    delay_min = -1;
    delay_max = -1;
    void'($value$plusargs("delay_min=%d", delay_min));
    void'($value$plusargs("delay_max=%d", delay_max));
    if ((delay_min >= 0) != (delay_max >= 0)) `TB_ERROR(("give both +delay_min and +delay_max"))
    if ($value$plusargs("case=%s", folder)) begin
      path = {folder, "/sums.hex"};
      read_sums();
    end else if (required) begin
      `TB_ERROR(("+accum_sums needs +case=FOLDER"))
    end
  end

  // --------------------------------------------------------------------------
  // Gates through the accumulator
  // --------------------------------------------------------------------------
  shot_info_t  entering[$];
  gate_end_t   ending[$];
  shot_info_t  shot;
  sum_record_t current;
  bit          in_gate;
  bit          checked;
  int          beat;
  int          next_record;
  int          mismatched_beats;
  int          compared_records;
  int          compared_beats;
  int          skipped_optional;

  function automatic void start_gate();
    checked = 1'b0;
    if (entering.size() == 0) begin
      `TB_ERROR(("accumulator sums: cycle %0d: gate leaves without one entering", cycle))
      shot = '0;
      return;
    end
    shot = entering.pop_front();
    if (!active || shot.shots <= 1 || int'(shot.k) != int'(shot.shots) - 1) return;
    while (next_record < records.size() && records[next_record].optional
           && records[next_record].seq != shot.seq) begin
      skipped_optional++;
      next_record++;
    end
    if (next_record >= records.size() || records[next_record].seq != shot.seq) begin
      `TB_ERROR(("accumulator sums: cycle %0d: summed gate of shot %0d (k=%0d, N=%0d) has no record in %s",
                 cycle, shot.seq, shot.k, shot.shots, path))
      return;
    end
    current = records[next_record];
    next_record++;
    checked          = 1'b1;
    mismatched_beats = 0;
    if (current.k != int'(shot.k) || current.shots != int'(shot.shots)) begin
      `TB_ERROR(("accumulator sums: shot %0d: k=%0d N=%0d, %s:%0d has k=%0d N=%0d", shot.seq,
                 shot.k, shot.shots, path, current.line, current.k, current.shots))
    end
  endfunction

  function automatic void compare_beat(acc_beat_t got, acc_desc_t desc);
    sum_word_t         expected;
    logic [SUM_W-1:0]  got_sum;
    logic [SUM_W-1:0]  expected_sum;
    int                lane;

    if (beat == 0
        && (int'(desc.count) != current.count || desc.noise_sum != current.noise)) begin
      `TB_ERROR(("accumulator sums: cycle %0d: shot %0d: descriptor count %0d noise %h, expected count %0d noise %h",
                 cycle, shot.seq, desc.count, desc.noise_sum, current.count, current.noise))
    end
    expected = words[current.first_word+beat];
    if ({got.sum, got.clip} === expected) return;
    mismatched_beats++;
    if (mismatched_beats > REPORT_LIMIT) return;
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      for (int sample = 0; sample < int'(BEAT_SAMPLES); sample++) begin
        lane         = channel * BEAT_SAMPLES + sample;
        got_sum      = got.sum[channel][sample];
        expected_sum = expected[LANES_PER_BEAT+lane*SUM_W+:SUM_W];
        if (got_sum !== expected_sum || got.clip[channel][sample] !== expected[lane]) begin
          `TB_ERROR(("accumulator sums: cycle %0d: shot %0d beat %0d channel %0d bin %0d: sum %0d clip %b, expected %0d clip %b (%s:%0d)",
                     cycle, shot.seq, beat, channel, beat * BEAT_SAMPLES + sample,
                     $signed(got_sum), got.clip[channel][sample], $signed(expected_sum),
                     expected[lane], path, current.line + 1 + beat))
        end
      end
    end
  endfunction

  function automatic void end_gate();
    gate_end_t gate_end;
    if (checked && mismatched_beats > REPORT_LIMIT) begin
      `TB_ERROR(("accumulator sums: shot %0d: %0d beats differ, the first %0d reported", shot.seq,
                 mismatched_beats, REPORT_LIMIT))
    end
    if (checked) begin
      compared_records++;
      compared_beats += beat;
    end
    gate_end.checked = checked;
    gate_end.record  = current;
    ending.push_back(gate_end);
    in_gate = 1'b0;
    checked = 1'b0;
  endfunction

  function automatic void compare_result(acc_result_t got);
    gate_end_t gate_end;
    if (ending.size() == 0) begin
      `TB_ERROR(("accumulator sums: cycle %0d: result without a gate", cycle))
      return;
    end
    gate_end = ending.pop_front();

    // Delay bound for a sequence against the programmed limits
    if (got.final_shot && got.sum_record && delay_min >= 0) begin
      delays_checked++;
      if (int'(got.delay) < delay_min || int'(got.delay) > delay_max) begin
        `TB_ERROR(("accumulator sums: cycle %0d: sequence delay %0d outside %0d to %0d", cycle,
                   got.delay, delay_min, delay_max))
      end
    end

    if (!gate_end.checked) return;
    if (!got.final_shot || !got.sum_record || got.saturated != gate_end.record.saturated
        || int'(got.count) != gate_end.record.count
        || int'(got.t0_frac) != gate_end.record.fraction
        || int'(got.delay) != gate_end.record.delay) begin
      `TB_ERROR(("accumulator sums: cycle %0d: shot %0d result final %0d sum %0d saturated %0d count %0d fraction %0d delay %0d, expected 1 1 %0d %0d %0d %0d",
                 cycle, gate_end.record.seq, got.final_shot, got.sum_record, got.saturated,
                 got.count, got.t0_frac, got.delay, gate_end.record.saturated,
                 gate_end.record.count, gate_end.record.fraction, gate_end.record.delay))
    end
  endfunction

  // A reset cuts the gate in flight. Its beats so far have been compared, and
  // a record the model lost to the reset is marked optional in the file.
  always @(posedge clk) begin
    if (!rst_n) begin
      entering.delete();
      ending.delete();
      in_gate = 1'b0;
      checked = 1'b0;
    end else begin
      if (capture_accum_valid && capture_accum_beat.first) begin
        entering.push_back(capture_accum_desc.info);
      end

      if (accum_gain_valid) begin
        if (accum_gain_beat.first) begin
          if (in_gate) begin
            `TB_ERROR(("accumulator sums: cycle %0d: first beat inside a gate", cycle))
          end
          in_gate = 1'b1;
          beat    = 0;
          start_gate();
        end
        if (!in_gate) begin
          `TB_ERROR(("accumulator sums: cycle %0d: beat outside a gate", cycle))
        end else begin
          if (checked) compare_beat(accum_gain_beat, accum_gain_desc);
          beat++;
          if (accum_gain_beat.last != (beat == int'(GATE_BEATS))) begin
            `TB_ERROR(("accumulator sums: cycle %0d: last flag %0d at beat %0d", cycle,
                       accum_gain_beat.last, beat - 1))
          end
          if (accum_gain_beat.last) end_gate();
        end
      end

      if (accum_regs_valid) compare_result(accum_regs_result);
    end
  end

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  function automatic void report();
    int missed;
    if (delay_min >= 0) begin
      $display("accumulator sums: %0d sequence delays within %0d to %0d", delays_checked,
               delay_min, delay_max);
      if (delays_checked == 0) `TB_ERROR(("accumulator sums: no sequence delay checked"))
    end
    if (!active) begin
      if (!required) $display("accumulator sums: no sums.hex, not compared");
      return;
    end
    missed = 0;
    for (int index = next_record; index < records.size(); index++) begin
      if (records[index].optional) begin
        skipped_optional++;
      end else begin
        missed++;
        if (missed <= int'(REPORT_LIMIT)) begin
          `TB_ERROR(("accumulator sums: summed gate of shot %0d (%s:%0d) never left the accumulator",
                     records[index].seq, path, records[index].line))
        end
      end
    end
    if (required && compared_records == 0) begin
      `TB_ERROR(("accumulator sums: no summed gate compared"))
    end
    $display("accumulator sums: %0d of %0d records compared in %0d beats, %0d optional not seen",
             compared_records, records.size(), compared_beats, skipped_optional);
  endfunction

endmodule

// A flat netlist has no slr_accum to bind into.
`ifndef SLR_GATE_LEVEL
bind slr_accum tb_accum_mon u_tb_accum_mon (
  .clk                (clk),
  .rst_n              (rst_n),
  .capture_accum_valid(capture_accum_valid),
  .capture_accum_beat (capture_accum_beat),
  .capture_accum_desc (capture_accum_desc),
  .accum_gain_valid   (accum_gain_valid),
  .accum_gain_beat    (accum_gain_beat),
  .accum_gain_desc    (accum_gain_desc),
  .accum_regs_valid   (accum_regs_valid),
  .accum_regs_result  (accum_regs_result)
);
`endif
