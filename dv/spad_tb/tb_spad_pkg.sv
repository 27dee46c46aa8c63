// ============================================================================
// tb_spad_pkg.sv : SPAD testbench constants, register map and beat text
// ============================================================================

// Beat decoders and helpers read only the fields they print or compare.
/* verilator lint_off UNUSEDSIGNAL */

package tb_spad_pkg;

  import slr_spad_pkg::*;

  // --------------------------------------------------------------------------
  // Build and run control
  // --------------------------------------------------------------------------
  localparam string BUILD_NAME = (BEAMS == 2) ? "spad_reduced" : "spad";

  // verilog_format: off
  localparam int     ADDR_W           = AXIL_ADDR_W;
  localparam int     DATA_W           = AXIL_DATA_W;
  localparam int     STRB_W           = AXIL_DATA_W / 8;
  localparam longint QUIET_CYCLES     = 256;
  // Watchdog allowance of every case command on top of its own cycles
  localparam longint COMMAND_SLACK    = 64;
  localparam longint DIRECTED_LIMIT   = 400_000;
  // Cycles of the bank clear after reset, and a margin for its flag
  localparam longint CLEAR_CYCLES     = longint'(BANK_WORDS);
  localparam longint CLEAR_MARGIN     = 16;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam logic [ADDR_W-1:0] REG_ID                 = 12'h000;
  localparam logic [ADDR_W-1:0] REG_BUILD              = 12'h004;
  localparam logic [ADDR_W-1:0] REG_CTRL               = 12'h008;
  localparam logic [ADDR_W-1:0] REG_STATUS             = 12'h00C;
  localparam logic [ADDR_W-1:0] REG_SEQ_NEXT           = 12'h010;
  localparam logic [ADDR_W-1:0] REG_RELEASE            = 12'h014;
  localparam logic [ADDR_W-1:0] REG_SHOTS              = 12'h100;
  localparam logic [ADDR_W-1:0] REG_NUM_BINS           = 12'h104;
  localparam logic [ADDR_W-1:0] REG_BIN_SHIFT          = 12'h108;
  localparam logic [ADDR_W-1:0] REG_MODE               = 12'h10C;
  localparam logic [ADDR_W-1:0] REG_DEAD_BINS          = 12'h110;
  localparam logic [ADDR_W-1:0] REG_BEAM_MASK          = 12'h114;
  localparam logic [ADDR_W-1:0] REG_GATE_START         = 12'h140;
  localparam logic [ADDR_W-1:0] REG_CNT_SHOTS          = 12'h200;
  localparam logic [ADDR_W-1:0] REG_CNT_DROPPED_SHOTS  = 12'h204;
  localparam logic [ADDR_W-1:0] REG_CNT_FRAMING        = 12'h208;
  localparam logic [ADDR_W-1:0] REG_CNT_EVENTS_IN      = 12'h20C;
  localparam logic [ADDR_W-1:0] REG_CNT_EVENTS_OUT     = 12'h210;
  localparam logic [ADDR_W-1:0] REG_CNT_EVENTS_NO_SHOT = 12'h214;
  localparam logic [ADDR_W-1:0] REG_CNT_EVENTS_DROPPED = 12'h218;
  localparam logic [ADDR_W-1:0] REG_CNT_SATURATED_BINS = 12'h21C;
  localparam logic [ADDR_W-1:0] REG_CNT_FULL_BINS      = 12'h220;
  localparam logic [ADDR_W-1:0] REG_CNT_HISTOGRAMS     = 12'h224;

  localparam logic [DATA_W-1:0] CTRL_ENABLE            = 32'h1;
  localparam logic [DATA_W-1:0] CTRL_COMMIT            = 32'h2;
  localparam logic [DATA_W-1:0] CTRL_CLEAR_COUNTERS    = 32'h4;

  localparam logic [DATA_W-1:0] STATUS_COMMIT_PENDING  = 32'h01;
  localparam logic [DATA_W-1:0] STATUS_COMMIT_ERR      = 32'h02;
  localparam logic [DATA_W-1:0] STATUS_CLEARING        = 32'h04;
  localparam logic [DATA_W-1:0] STATUS_SHOT_OPEN       = 32'h08;
  localparam logic [DATA_W-1:0] STATUS_HIST_OPEN       = 32'h10;
  localparam logic [DATA_W-1:0] STATUS_HIST_WAITING    = 32'h20;
  localparam logic [DATA_W-1:0] STATUS_READOUT_BUSY    = 32'h40;
  // verilog_format: on

  localparam logic [DATA_W-1:0] BEAM_MASK_ALL = DATA_W'((64'd1 << BEAMS) - 1);

  // BUILD: beams, log2 bins per bank, log2 largest N
  localparam logic [DATA_W-1:0] BUILD_VALUE = {
    8'd0, 8'($clog2(SHOTS_MAX)), 8'($clog2(BINS_MAX)), 8'(BEAMS)
  };

  localparam logic [DATA_W-1:0] RELEASE_VALUE = {16'd0, RELEASE_MAJOR, RELEASE_MINOR};

  // Setting register: offset, name, field mask, default after reset
  typedef struct {
    logic [ADDR_W-1:0] addr;
    string             name;
    logic [DATA_W-1:0] mask;
    logic [DATA_W-1:0] reset_value;
  } register_t;

  function automatic register_t make_register(logic [ADDR_W-1:0] addr, string name,
                                              logic [DATA_W-1:0] mask,
                                              logic [DATA_W-1:0] reset_value);
    register_t entry;
    entry.addr        = addr;
    entry.name        = name;
    entry.mask        = mask;
    entry.reset_value = reset_value;
    return entry;
  endfunction

  function automatic void setting_registers(ref register_t table_out[$]);
    table_out.delete();
    table_out.push_back(make_register(REG_CTRL, "CTRL", 32'h1, 32'h0));
    table_out.push_back(make_register(REG_SHOTS, "SHOTS", 32'h7FF, 32'd1));
    table_out.push_back(make_register(REG_NUM_BINS, "NUM_BINS", 32'h7FF, DATA_W'(BINS_MAX)));
    table_out.push_back(make_register(REG_BIN_SHIFT, "BIN_SHIFT", 32'h7, 32'd0));
    table_out.push_back(make_register(REG_MODE, "MODE", 32'h3, 32'd0));
    table_out.push_back(make_register(REG_DEAD_BINS, "DEAD_BINS", 32'hFF, 32'd1));
    table_out.push_back(make_register(REG_BEAM_MASK, "BEAM_MASK", BEAM_MASK_ALL, BEAM_MASK_ALL));
    for (int b = 0; b < BEAMS; b++) begin
      table_out.push_back(make_register(REG_GATE_START + ADDR_W'(4 * b),
                                        $sformatf("GATE_START[%0d]", b), 32'hFFFF, 32'd0));
    end
  endfunction

  function automatic void read_only_registers(ref register_t table_out[$]);
    table_out.delete();
    table_out.push_back(make_register(REG_ID, "ID", '1, SPAD_ID));
    table_out.push_back(make_register(REG_BUILD, "BUILD", '1, BUILD_VALUE));
    table_out.push_back(make_register(REG_SEQ_NEXT, "SEQ_NEXT", '1, 32'd0));
    table_out.push_back(make_register(REG_RELEASE, "RELEASE", '1, RELEASE_VALUE));
    table_out.push_back(make_register(REG_CNT_SHOTS, "CNT_SHOTS", '1, 32'd0));
    table_out.push_back(make_register(REG_CNT_DROPPED_SHOTS, "CNT_DROPPED_SHOTS", '1, 32'd0));
    table_out.push_back(make_register(REG_CNT_FRAMING, "CNT_FRAMING", '1, 32'd0));
    table_out.push_back(make_register(REG_CNT_EVENTS_IN, "CNT_EVENTS_IN", '1, 32'd0));
    table_out.push_back(make_register(REG_CNT_EVENTS_OUT, "CNT_EVENTS_OUT", '1, 32'd0));
    table_out.push_back(make_register(REG_CNT_EVENTS_NO_SHOT, "CNT_EVENTS_NO_SHOT", '1, 32'd0));
    table_out.push_back(make_register(REG_CNT_EVENTS_DROPPED, "CNT_EVENTS_DROPPED", '1, 32'd0));
    table_out.push_back(make_register(REG_CNT_SATURATED_BINS, "CNT_SATURATED_BINS", '1, 32'd0));
    table_out.push_back(make_register(REG_CNT_FULL_BINS, "CNT_FULL_BINS", '1, 32'd0));
    table_out.push_back(make_register(REG_CNT_HISTOGRAMS, "CNT_HISTOGRAMS", '1, 32'd0));
  endfunction

  // Word offsets that the map leaves free. GATE_START[b] for b at or above
  // BEAMS counts as unmapped.
  function automatic void unmapped_registers(ref logic [ADDR_W-1:0] list[$]);
    list.delete();
    list.push_back(12'h018);
    list.push_back(12'h0FC);
    list.push_back(12'h118);
    list.push_back(12'h13C);
    list.push_back(REG_GATE_START + ADDR_W'(4 * BEAMS));
    list.push_back(12'h1FC);
    list.push_back(12'h228);
    list.push_back(12'h3FC);
    list.push_back(12'h800);
    list.push_back(12'hFFC);
  endfunction

  // --------------------------------------------------------------------------
  // Beats
  // --------------------------------------------------------------------------
  function automatic int beats_per_beam(int num_bins);
    return 2 + num_bins / BEAT_BINS;
  endfunction

  function automatic string beat_text(logic [HIST_DATA_W-1:0] data, logic last);
    return $sformatf("%064h %0b", data, last);
  endfunction

  function automatic string header_text(logic [HIST_DATA_W-1:0] data);
    spad_header_beat_t header;
    header = spad_header_beat_t'(data);
    return $sformatf({"KIND %0d FORMAT %0d BEAM %0d MODE %0d BIN_SHIFT %0d DEAD_BINS %0d ",
                      "NUM_BINS %0d SHOTS %0d DROPPED %0d GATE_START %0d SEQ %0d TOD 0x%0h"},
                     header.kind, header.format, header.beam, header.mode, header.bin_shift,
                     header.dead_bins, header.num_bins, header.shots, header.dropped,
                     header.gate_start, header.seq_first, header.tod_first);
  endfunction

  function automatic string trailer_text(logic [HIST_DATA_W-1:0] data);
    spad_trailer_beat_t trailer;
    trailer = spad_trailer_beat_t'(data);
    return $sformatf({"KIND %0d FORMAT %0d BEAM %0d FLAGS 0x%02h NO_INFO %0d SATURATED %0d ",
                      "NEGATIVE %0d FULL %0d PREGATE %0d SEQ %0d"},
                     trailer.kind, trailer.format, trailer.beam, trailer.flags, trailer.no_info,
                     trailer.saturated, trailer.negative, trailer.full, trailer.pregate,
                     trailer.seq_first);
  endfunction

  // Fields of a beat whose kind the packet position gives
  function automatic string beat_fields(logic [HIST_DATA_W-1:0] data, int position, logic last);
    if (position == 0) return {"header: ", header_text(data)};
    if (last) return {"trailer: ", trailer_text(data)};
    return $sformatf("bin beat %0d", position - 1);
  endfunction

  // --------------------------------------------------------------------------
  // Text parsing
  // --------------------------------------------------------------------------
  // Hex number of up to 64 digits. Returns 0 on any other character.
  function automatic bit parse_hex(string word, output logic [255:0] value);
    value = '0;
    if (word.len() == 0 || word.len() > 64) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      byte        character;
      logic [3:0] digit;
      character = word.getc(i);
      if (character >= "0" && character <= "9") begin
        digit = 4'(int'(character) - int'("0"));
      end else if (character >= "a" && character <= "f") begin
        digit = 4'(int'(character) - int'("a") + 10);
      end else if (character >= "A" && character <= "F") begin
        digit = 4'(int'(character) - int'("A") + 10);
      end else begin
        return 1'b0;
      end
      value = {value[251:0], digit};
    end
    return 1'b1;
  endfunction

  // Decimal number that fits a longint. Returns 0 on any other character.
  function automatic bit parse_decimal(string word, output longint value);
    value = 0;
    if (word.len() == 0 || word.len() > 18) return 1'b0;
    for (int i = 0; i < word.len(); i++) begin
      byte character;
      character = word.getc(i);
      if (character < "0" || character > "9") return 1'b0;
      value = value * 10 + longint'(character) - longint'("0");
    end
    return 1'b1;
  endfunction

endpackage
