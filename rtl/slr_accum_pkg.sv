// ============================================================================
// slr_accum_pkg.sv : accumulator latencies, memory word and controls
// ============================================================================

package slr_accum_pkg;

  import slr_pkg::*;

  // --------------------------------------------------------------------------
  // Timing
  // --------------------------------------------------------------------------

  // Cycles from an input beat to its output beat
  localparam int unsigned ACCUM_LATENCY = 4;
  // The next two are read by the checker, the testbench and the record packer
  /* verilator lint_off UNUSEDPARAM */
  // Cycles from a gate's last input beat to its record result
  localparam int unsigned RESULT_LATENCY = ACCUM_LATENCY + 1;
  // Cycles from a memory read of a beat to the write-back of that beat. It
  // must be odd so that the read and the write fall in opposite banks.
  localparam int unsigned RMW_LATENCY = 3;
  // Idle input cycles needed between two gates, far below GATE_SPACING
  localparam int unsigned GATE_GAP_MIN = 4;
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Memory
  // --------------------------------------------------------------------------

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_WORDS = GATE_BEATS / BANKS;
  localparam int unsigned BANK_ADDR_W = GATE_BEAT_W - 1;
  localparam int unsigned FRAC_SUM_W = FRAC_W + COUNT_W;
  // A memory word plus one sample before saturation
  localparam int unsigned RAW_SUM_W = SUM_W + 1;

  typedef struct packed {
    logic [CHANNELS-1:0][BEAT_SAMPLES-1:0]            clip;
    logic [CHANNELS-1:0][BEAT_SAMPLES-1:0][SUM_W-1:0] total;
  } acc_word_t;

  localparam int unsigned WORD_W = $bits(acc_word_t);

  // The RAM wrapper keeps up to 4,096 bits in flops. Above that the word is
  // padded to whole macro columns: 64 bits for the 128-word macro, 256 bits
  // for the 256-word one.
  localparam int unsigned RAM_FLOP_BITS = 4096;
  localparam int unsigned RAM_COLUMN_W   = (BANK_WORDS * WORD_W <= RAM_FLOP_BITS) ? 1 :
                                           (BANK_WORDS <= 128) ? 64 : 256;
  localparam int unsigned RAM_WORD_W = (WORD_W + RAM_COLUMN_W - 1) / RAM_COLUMN_W * RAM_COLUMN_W;

  // --------------------------------------------------------------------------
  // Pipeline control
  // --------------------------------------------------------------------------

  // What a shot does with the memory and its record, fixed at its first beat
  typedef struct packed {
    logic seq_start;
    logic read_mem;
    logic write_mem;
    logic sum_record;
    logic final_shot;
    logic contribute;
  } shot_mode_t;

  typedef struct packed {
    logic                   first;
    logic                   last;
    logic [GATE_BEAT_W-1:0] index;
    shot_mode_t             mode;
  } beat_ctrl_t;

endpackage
