// ============================================================================
// tb_pkg.sv : top-level testbench constants, register map and record layout
// ============================================================================

package tb_pkg;

  import slr_build_pkg::*;

  // --------------------------------------------------------------------------
  // Port widths
  // --------------------------------------------------------------------------
  localparam int CHANNELS     = NUM_CHANNELS;
  localparam int BEAT         = 4;
  localparam int SAMPLE_W     = 12;
  localparam int TOD_W        = 64;
  localparam int SEQ_W        = 32;
  localparam int NAV_W        = 64;
  localparam int RECORD_W     = 256;
  localparam int ADDR_W       = 13;
  localparam int DATA_W       = 32;
  localparam int STRB_W       = DATA_W / 8;
  localparam int T0_W         = BEAT * SAMPLE_W;
  localparam int ADC_W        = CHANNELS * T0_W;
  localparam int STIM_W       = 2 * CHANNELS + 1 + T0_W + ADC_W;
  localparam int GATE_LENGTH  = GATE_SAMPLES;

  localparam string BUILD_NAME = (GATE_SAMPLES == 2048) ? "large" :
                                 (GATE_SAMPLES == 1024) ? "small" : "reduced";

  typedef logic [CHANNELS-1:0][BEAT-1:0][SAMPLE_W-1:0] adc_data_t;
  typedef logic [BEAT-1:0][SAMPLE_W-1:0]               t0_data_t;

  // Stimulus word of the case format, most significant field first
  typedef struct packed {
    logic [CHANNELS-1:0] trigger;
    logic [CHANNELS-1:0] valid;
    logic                t0_valid;
    t0_data_t            t0_data;
    adc_data_t           adc_data;
  } stim_t;

  // --------------------------------------------------------------------------
  // Run control
  // --------------------------------------------------------------------------
  // The initial reset holds rst_n low from FIRST_CYCLE to cycle -3, so the
  // internal reset ends at the edge that closes cycle -1.
  localparam longint FIRST_CYCLE       = -10;
  localparam longint CASE_MARGIN       = 4096;
  localparam longint DIRECTED_LIMIT    = 40_000;
  localparam int     STIM_DEPTH        = 1 << 21;

  // Register response limits
  localparam int     TABLE_RESPONSE_LIMIT = 32;
  localparam int     IDLE_COMMIT_LIMIT    = 16;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [ADDR_W-1:0] REG_ID            = 13'h000;
  localparam logic [ADDR_W-1:0] REG_BUILD         = 13'h004;
  localparam logic [ADDR_W-1:0] REG_CTRL          = 13'h008;
  localparam logic [ADDR_W-1:0] REG_STATUS        = 13'h00C;
  localparam logic [ADDR_W-1:0] REG_SEQ_NEXT      = 13'h010;
  localparam logic [ADDR_W-1:0] REG_CH_ENABLE     = 13'h100;
  localparam logic [ADDR_W-1:0] REG_SHOTS         = 13'h104;
  localparam logic [ADDR_W-1:0] REG_T0_WINDOW     = 13'h108;
  localparam logic [ADDR_W-1:0] REG_T0_THRESHOLD  = 13'h10C;
  localparam logic [ADDR_W-1:0] REG_T0_NOMINAL    = 13'h110;
  localparam logic [ADDR_W-1:0] REG_GATE_DELAY    = 13'h114;
  localparam logic [ADDR_W-1:0] REG_DELAY_MIN     = 13'h118;
  localparam logic [ADDR_W-1:0] REG_DELAY_MAX     = 13'h11C;
  localparam logic [ADDR_W-1:0] REG_TRACK_CTRL    = 13'h120;
  localparam logic [ADDR_W-1:0] REG_TRACK_TARGET  = 13'h124;
  localparam logic [ADDR_W-1:0] REG_TRACK_STEP    = 13'h128;
  localparam logic [ADDR_W-1:0] REG_WEIGHT        = 13'h140;
  localparam logic [ADDR_W-1:0] REG_COMBINE_SHIFT = 13'h160;
  localparam logic [ADDR_W-1:0] REG_NIR_GAIN      = 13'h164;
  localparam logic [ADDR_W-1:0] REG_GAIN_STEP     = 13'h168;
  localparam logic [ADDR_W-1:0] REG_FILT_SHIFT    = 13'h16C;
  localparam logic [ADDR_W-1:0] REG_SURF_FACTOR   = 13'h170;
  localparam logic [ADDR_W-1:0] REG_SURF_WINDOW   = 13'h174;
  localparam logic [ADDR_W-1:0] REG_LANE_OFFSET   = 13'h178;
  localparam logic [ADDR_W-1:0] REG_BOT_BLANK     = 13'h180;
  localparam logic [ADDR_W-1:0] REG_BOT_FACTOR    = 13'h184;
  localparam logic [ADDR_W-1:0] REG_BOT_WIDTH     = 13'h188;
  localparam logic [ADDR_W-1:0] REG_BOT_CONF_MIN  = 13'h18C;
  localparam logic [ADDR_W-1:0] REG_SHALLOW_LIMIT = 13'h190;
  localparam logic [ADDR_W-1:0] REG_DECAY_STEP    = 13'h194;
  localparam logic [ADDR_W-1:0] REG_GROUP_INDEX   = 13'h198;
  localparam logic [ADDR_W-1:0] REG_GREEN_TAIL    = 13'h19C;
  localparam logic [ADDR_W-1:0] REG_DECAY_MODE    = 13'h1A0;
  localparam logic [ADDR_W-1:0] REG_COEF_GREEN    = 13'h200;
  localparam logic [ADDR_W-1:0] REG_COEF_NIR      = 13'h280;
  localparam logic [ADDR_W-1:0] REG_COUNTERS      = 13'h300;
  localparam logic [ADDR_W-1:0] REG_GAIN_TABLE    = 13'h1000;
  localparam logic [ADDR_W-1:0] REG_DECAY_TABLE   = 13'h1800;

  localparam int TAPS          = 24;
  localparam int COUNTER_COUNT = 10;
  localparam int TABLE_WORDS   = 512;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h534C_5250;

  localparam logic [DATA_W-1:0] CTRL_ENABLE = 32'h1;
  localparam logic [DATA_W-1:0] CTRL_COMMIT = 32'h2;
  localparam logic [DATA_W-1:0] CTRL_CLEAR  = 32'h4;

  localparam logic [DATA_W-1:0] STATUS_COMMIT_ERR = 32'h2;

  // BUILD: channels, log2 S, largest N, shot queue depth
  localparam logic [DATA_W-1:0] BUILD_VALUE = {
    8'(SHOT_QUEUE_DEPTH), 8'(MAX_SHOTS), 8'($clog2(GATE_SAMPLES)), 8'(CHANNELS)
  };

  // STATUS word from its fields
  typedef struct packed {
    logic [15:0] unused;
    logic [3:0]  staged_gen;
    logic [3:0]  active_gen;
    logic        decay_pending;
    logic        decay_bank;
    logic        gain_pending;
    logic        gain_bank;
    logic        reserved;
    logic        idle;
    logic        commit_err;
    logic        commit_busy;
  } status_t;

  // IDLE is read as disabled with no shot in flight. The directed tests read
  // STATUS only with no shot in flight, so it follows ENABLE.
  function automatic logic [DATA_W-1:0] status_word(logic busy, logic err, logic in_flight,
                                                     logic gain_bank, logic gain_pending,
                                                     int generation);
    status_t status;
    status               = '0;
    status.commit_busy   = busy;
    status.commit_err    = err;
    status.idle          = !in_flight;
    status.gain_bank     = gain_bank;
    status.gain_pending  = gain_pending;
    status.active_gen    = 4'(generation);
    status.staged_gen    = 4'(generation);
    return status;
  endfunction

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
    logic [DATA_W-1:0] channel_mask;
    channel_mask = (32'h1 << CHANNELS) - 1;
    table_out.delete();
    table_out.push_back(make_register(REG_CH_ENABLE, "CH_ENABLE", channel_mask, channel_mask));
    table_out.push_back(make_register(REG_SHOTS, "SHOTS", 32'h7F, 32'd1));
    table_out.push_back(make_register(REG_T0_WINDOW, "T0_WINDOW", 32'h03FF_03FF, 32'd64 << 16));
    table_out.push_back(make_register(REG_T0_THRESHOLD, "T0_THRESHOLD", 32'hFFF, 32'd2048));
    table_out.push_back(make_register(REG_T0_NOMINAL, "T0_NOMINAL", 32'hFFFF, 32'd0));
    table_out.push_back(make_register(REG_GATE_DELAY, "GATE_DELAY", 32'hFFFF, 32'd256));
    table_out.push_back(make_register(REG_DELAY_MIN, "DELAY_MIN", 32'hFFFF, 32'd0));
    table_out.push_back(make_register(REG_DELAY_MAX, "DELAY_MAX", 32'hFFFF, 32'd65535));
    table_out.push_back(make_register(REG_TRACK_CTRL, "TRACK_CTRL", 32'hFF01, 32'd8 << 8));
    table_out.push_back(make_register(REG_TRACK_TARGET, "TRACK_TARGET", 32'hF_FFFF, 32'd0));
    table_out.push_back(make_register(REG_TRACK_STEP, "TRACK_STEP", 32'hFFFF, 32'd64));
    for (int c = 0; c < CHANNELS; c++) begin
      table_out.push_back(make_register(REG_WEIGHT + 13'(4 * c), $sformatf("WEIGHT[%0d]", c),
                                        32'hFF, 32'd1));
    end
    table_out.push_back(make_register(REG_COMBINE_SHIFT, "COMBINE_SHIFT", 32'h1F, 32'd0));
    table_out.push_back(make_register(REG_NIR_GAIN, "NIR_GAIN", 32'hFFFF, 32'd4096));
    table_out.push_back(make_register(REG_GAIN_STEP, "GAIN_STEP", 32'h3, 32'd0));
    table_out.push_back(make_register(REG_FILT_SHIFT, "FILT_SHIFT", 32'h1F1F, 32'd0));
    table_out.push_back(make_register(REG_SURF_FACTOR, "SURF_FACTOR", 32'hFFFF_FFFF,
                                      {16'd1024, 16'd1024}));
    table_out.push_back(make_register(REG_SURF_WINDOW, "SURF_WINDOW", 32'h3F, 32'd8));
    table_out.push_back(make_register(REG_LANE_OFFSET, "LANE_OFFSET", 32'hFFFF_FFFF, 32'd0));
    table_out.push_back(make_register(REG_BOT_BLANK, "BOT_BLANK", 32'h3FF, 32'd24));
    table_out.push_back(make_register(REG_BOT_FACTOR, "BOT_FACTOR", 32'hFFFF, 32'd1024));
    table_out.push_back(make_register(REG_BOT_WIDTH, "BOT_WIDTH", 32'h3F3F, 32'h3F01));
    table_out.push_back(make_register(REG_BOT_CONF_MIN, "BOT_CONF_MIN", 32'h1F, 32'd0));
    table_out.push_back(make_register(REG_SHALLOW_LIMIT, "SHALLOW_LIMIT", 32'hFF, 32'd3));
    table_out.push_back(make_register(REG_DECAY_STEP, "DECAY_STEP", 32'h3, 32'd0));
    table_out.push_back(make_register(REG_GROUP_INDEX, "GROUP_INDEX", 32'hFF_FFFF, 32'd5_620_367));
    table_out.push_back(make_register(REG_GREEN_TAIL, "GREEN_TAIL", 32'h1F_00FF, 32'h8_0050));
    table_out.push_back(make_register(REG_DECAY_MODE, "DECAY_MODE", 32'h303, 32'd0));
    for (int t = 0; t < TAPS; t++) begin
      table_out.push_back(make_register(REG_COEF_GREEN + 13'(4 * t),
                                        $sformatf("COEF_GREEN[%0d]", t), 32'hFFF, 32'd0));
    end
    for (int t = 0; t < TAPS; t++) begin
      table_out.push_back(make_register(REG_COEF_NIR + 13'(4 * t),
                                        $sformatf("COEF_NIR[%0d]", t), 32'hFFF, 32'd0));
    end
  endfunction

  // Word offsets that the map leaves free. WEIGHT[c] for c at or above
  // CHANNELS counts as unmapped.
  function automatic void unmapped_registers(ref logic [ADDR_W-1:0] list[$]);
    list.delete();
    list.push_back(13'h014);
    list.push_back(13'h0FC);
    list.push_back(13'h12C);
    list.push_back(13'h13C);
    for (int c = CHANNELS; c < 8; c++) list.push_back(REG_WEIGHT + 13'(4 * c));
    list.push_back(13'h17C);
    list.push_back(13'h1A4);
    list.push_back(13'h1FC);
    list.push_back(13'h260);
    list.push_back(13'h27C);
    list.push_back(13'h2E0);
    list.push_back(13'h2FC);
    list.push_back(13'h328);
    list.push_back(13'h3FC);
    list.push_back(13'h800);
    list.push_back(13'hFFC);
  endfunction

  // --------------------------------------------------------------------------
  // Record layout
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [15:0] horiz_mm;
    logic [15:0]        depth_mm;
    logic [4:0]         conf;
    logic [5:0]         bot_width;
    logic [15:0]        bot_amp;
    logic [17:0]        water_path;
    logic [5:0]         surf_width;
    logic [15:0]        surf_amp;
    logic [23:0]        surf_range;
    logic [6:0]         count;
    logic [5:0]         k;
    logic [3:0]         lost;
    logic [3:0]         generation;
    logic [15:0]        flags;
    logic [63:0]        tod;
    logic [31:0]        seq;
  } record_t;

  function automatic string flag_name(int bit_index);
    case (bit_index)
      0:       return "NO_SURFACE";
      1:       return "SURF_NIR";
      2:       return "SURF_CLIPPED";
      3:       return "SURF_EDGE";
      4:       return "NO_BOTTOM";
      5:       return "BOT_EDGE";
      6:       return "SHALLOW";
      7:       return "T0_MISSING";
      8:       return "DEFERRED";
      9:       return "TRIG_SKEW";
      10:      return "SAMPLE_INVALID";
      11:      return "NAV_STALE";
      12:      return "SATURATED";
      13:      return "LOST";
      14:      return "FINAL";
      15:      return "START_EDGE";
      default: return "reserved";
    endcase
  endfunction

  function automatic string flag_text(logic [15:0] flags);
    string text;
    text = "";
    for (int i = 0; i < 16; i++) begin
      if (flags[i]) text = {text, (text == "") ? "" : "|", flag_name(i)};
    end
    return (text == "") ? "none" : text;
  endfunction

  function automatic string padded(string name);
    string text;
    text = name;
    while (text.len() < 11) text = {text, " "};
    return text;
  endfunction

  function automatic string field_line(string name, logic [63:0] got, logic [63:0] expected);
    return $sformatf("\n    %s got %0d (0x%0h), expected %0d (0x%0h)", padded(name), got, got,
                     expected, expected);
  endfunction

  // Field-by-field differences of two records
  function automatic string record_diff(record_t got, record_t expected);
    string text;
    text = "";
    if (got.seq != expected.seq) begin
      text = {text, field_line("SEQ", 64'(got.seq), 64'(expected.seq))};
    end
    if (got.tod != expected.tod) begin
      text = {text, field_line("TOD", got.tod, expected.tod)};
    end
    if (got.flags != expected.flags) begin
      text = {text, $sformatf("\n    %s got %s, expected %s", padded("FLAGS"),
                              flag_text(got.flags), flag_text(expected.flags))};
    end
    if (got.generation != expected.generation) begin
      text = {text, field_line("GEN", 64'(got.generation), 64'(expected.generation))};
    end
    if (got.lost != expected.lost) begin
      text = {text, field_line("LOST", 64'(got.lost), 64'(expected.lost))};
    end
    if (got.k != expected.k) begin
      text = {text, field_line("K", 64'(got.k), 64'(expected.k))};
    end
    if (got.count != expected.count) begin
      text = {text, field_line("COUNT", 64'(got.count), 64'(expected.count))};
    end
    if (got.surf_range != expected.surf_range) begin
      text = {text, field_line("SURF_RANGE", 64'(got.surf_range), 64'(expected.surf_range))};
    end
    if (got.surf_amp != expected.surf_amp) begin
      text = {text, field_line("SURF_AMP", 64'(got.surf_amp), 64'(expected.surf_amp))};
    end
    if (got.surf_width != expected.surf_width) begin
      text = {text, field_line("SURF_WIDTH", 64'(got.surf_width), 64'(expected.surf_width))};
    end
    if (got.water_path != expected.water_path) begin
      text = {text, field_line("WATER_PATH", 64'(got.water_path), 64'(expected.water_path))};
    end
    if (got.bot_amp != expected.bot_amp) begin
      text = {text, field_line("BOT_AMP", 64'(got.bot_amp), 64'(expected.bot_amp))};
    end
    if (got.bot_width != expected.bot_width) begin
      text = {text, field_line("BOT_WIDTH", 64'(got.bot_width), 64'(expected.bot_width))};
    end
    if (got.conf != expected.conf) begin
      text = {text, field_line("CONF", 64'(got.conf), 64'(expected.conf))};
    end
    if (got.depth_mm != expected.depth_mm) begin
      text = {text, field_line("DEPTH_MM", 64'(got.depth_mm), 64'(expected.depth_mm))};
    end
    if (got.horiz_mm != expected.horiz_mm) begin
      text = {text, $sformatf("\n    %s got %0d, expected %0d", padded("HORIZ_MM"),
                              got.horiz_mm, expected.horiz_mm)};
    end
    return text;
  endfunction

  function automatic string record_text(record_t record);
    return $sformatf({"SEQ %0d TOD 0x%0h FLAGS %s GEN %0d LOST %0d K %0d COUNT %0d ",
                      "SURF_RANGE %0d SURF_AMP %0d SURF_WIDTH %0d"},
                     record.seq, record.tod, flag_text(record.flags), record.generation,
                     record.lost, record.k, record.count, record.surf_range, record.surf_amp,
                     record.surf_width);
  endfunction

endpackage
