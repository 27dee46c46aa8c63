// ============================================================================
// tb_bottom.sv : bottom detector unit testbench
// ============================================================================

module tb_bottom;

  import slr_pkg::*;
  import slr_bottom_pkg::SURF_START_LATENCY;
  import slr_bottom_pkg::BOTTOM_LATENCY;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam longint CYCLE_LIMIT = 20_000_000;
  localparam int S = GATE_SAMPLES;
  localparam int BEATS = GATE_BEATS;
  localparam int LATENCY_LIMIT = 60;
  localparam int SURF_RESULT_LATENCY = 20;
  localparam int NIR_WAIT = 16;
  localparam int SHIFT_LIMIT = 16;
  localparam int WINDOW_SPAN = 31;
  localparam int FILT_HIGH = 2 ** (FILT_W - 1) - 1;
  localparam int FILT_LOW = -(2 ** (FILT_W - 1));
  localparam int POS_HIGH = 2 ** POS_W - 1;
  localparam int WATER_HIGH = 2 ** WATER_PATH_W - 1;
  localparam int ENTRIES = TABLE_ENTRIES;
  localparam int KEPT = 8;
  localparam int RUN_CYCLES = BEATS + BOTTOM_LATENCY + 4;
  localparam int CONF_HIGH = 31;
  localparam int RANDOM_W = 2048;
  localparam int FILTER_LEAD = 11;
  localparam int FILTER_LAG = 12;
  // Rising-edge start: bins searched below the surface and the reference's
  // distance after the crossing
  localparam int RISE_SPAN = 6;
  localparam int RISE_DISTANCE = 1209;
  // Decay-table entries are unsigned Q1.15
  localparam longint DECAY_ONE = 32768;
  // Residuals below this come only from ratios above 1
  localparam longint RESID_WIDE = -(longint'(1) <<< FILT_W);

  typedef enum int {
    TABLE_ZERO,
    TABLE_EXP,
    TABLE_RANDOM,
    TABLE_FULL,
    TABLE_STEPS
  } table_e;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------

  logic                           clk;
  logic                           rst_n;
  proc_set_t                      regs_bottom_settings;
  logic                           regs_bottom_table_bank;
  table_req_t                     regs_bottom_table_req;
  table_rsp_t                     bottom_regs_table_rsp;
  logic                           mfilt_bottom_valid;
  filt_beat_t                     mfilt_bottom_beat;
  lane_desc_t                     mfilt_bottom_desc;
  surf_start_t    [NUM_LANES-1:0] surf_bottom_start;
  logic                           surf_bottom_valid;
  surf_result_t                   surf_bottom_result;
  logic                           bottom_regs_valid;
  bottom_result_t                 bottom_regs_result;
  longint                         cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "tb_bottom: cycle limit %0d reached", CYCLE_LIMIT);
    end
  end

  slr_bottom u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_bottom_settings  (regs_bottom_settings),
      .regs_bottom_table_bank(regs_bottom_table_bank),
      .regs_bottom_table_req (regs_bottom_table_req),
      .bottom_regs_table_rsp (bottom_regs_table_rsp),
      .mfilt_bottom_valid    (mfilt_bottom_valid),
      .mfilt_bottom_beat     (mfilt_bottom_beat),
      .mfilt_bottom_desc     (mfilt_bottom_desc),
      .surf_bottom_start     (surf_bottom_start),
      .surf_bottom_valid     (surf_bottom_valid),
      .surf_bottom_result    (surf_bottom_result),
      .bottom_regs_valid     (bottom_regs_valid),
      .bottom_regs_result    (bottom_regs_result)
  );

  // --------------------------------------------------------------------------
  // Gate under test
  // --------------------------------------------------------------------------

  // Filtered green samples, gain and noise of the gate, the settings the
  // gate is processed with, and the surface decisions of both lanes
  int           gate_y              [        S];
  int           gate_nir            [        S];
  int           gate_gain           [        S];
  int           gate_noise;
  proc_set_t    gate_set;
  bit           gate_has            [NUM_LANES];
  bit           gate_edge           [NUM_LANES];
  int           gate_bin            [NUM_LANES];
  int           gate_decision       [NUM_LANES];
  int           gate_pos            [NUM_LANES];
  int           gate_reset_at;
  bit           gate_scramble;

  filt_beat_t   junk_beat;
  lane_desc_t   junk_desc;
  surf_result_t junk_result;
  proc_set_t    junk_settings;

  // Decay table banks as software wrote them
  int           table_bank_mem      [        2] [ENTRIES];
  bit           active_bank;

  // Model outputs kept for the statistics
  int           model_candidates;
  int           model_start_lane;
  int           model_start;
  int           model_lead;
  int           model_merged;
  int           model_peak;
  longint       model_phase;
  longint       model_ref_amp;
  longint       model_amp;
  longint       model_resid_min;
  bit           model_scaled_over;
  bit           model_fit_wide;
  // Neighbour the start amplitude reads: 1 after s, -1 before, 0 none, 2
  // and -2 beyond the gate's last and first bins
  int           model_neighbour;
  bit           model_lead_cut;
  // Rising-edge start: edge bin e, or -1 without one, and phi
  int           model_rise_edge;
  longint       model_rise_fraction;

  int           errors;
  int           gates_run;
  int           results_checked;
  int           amps_checked;
  int           stat_found;
  int           stat_no_bottom;
  int           stat_no_start;
  int           stat_nir;
  int           stat_green;
  int           stat_start_edge;
  int           stat_shallow;
  int           stat_overflow;
  int           stat_edge;
  int           stat_edge_start;
  int           stat_edge_end;
  int           stat_inner_first;
  int           stat_inner_last;
  int           stat_conf_full;
  int           stat_resets;
  int           stat_step           [        4];
  int           stat_frac_pos;
  int           stat_frac_neg;
  int           stat_water_clamp;
  int           stat_shallow_turbid;
  int           stat_clear_turbid;
  int           stat_shallow_merged;
  int           stat_mode           [        4];
  int           stat_phase_pos;
  int           stat_phase_neg;
  int           stat_phase_zero;
  int           stat_phase_changes;
  int           stat_ref_changes;
  int           stat_ref_outside;
  int           stat_blank_end;
  int           stat_phase_gate_end;
  int           stat_nir_limit;
  int           stat_scaled_over;
  int           stat_resid_wide;
  int           stat_fit_wide;
  int           stat_lead           [        4];
  int           stat_lead_next;
  int           stat_lead_previous;
  int           stat_lead_flat;
  int           stat_lead_gate_low;
  int           stat_lead_gate_high;
  int           stat_lead_moved;
  int           stat_lead_held;
  int           stat_lead_green_low;
  int           stat_lead_negative;
  int           stat_rise_lead      [        4];
  int           stat_rise_gap       [RISE_SPAN];
  int           stat_rise_phi_full;
  int           stat_rise_borrow;
  int           stat_rise_whole;
  int           stat_rise_far;
  int           stat_rise_first_bin;
  int           stat_rise_clipped;
  int           stat_rise_held;
  int           stat_rise_held_phi;
  int           stat_rise_last_beat;
  int           stat_rise_nir;
  int           stat_rise_phase_off;
  int           stat_rise_lead_off;

  // --------------------------------------------------------------------------
  // Arithmetic helpers
  // --------------------------------------------------------------------------

  function automatic longint clamp_long(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int clamp_int(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic longint floor_div(longint value, longint divisor);
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic int offset_value(logic [OFFSET_W-1:0] offset);
    return int'(signed'(offset));
  endfunction

  // Decay value for n bins past the start, interpolated between entries
  function automatic longint decay_at(int n, int step_log2);
    int     index;
    int     rest;
    longint entry0;
    longint entry1;
    index  = n >> step_log2;
    rest   = n - (index << step_log2);
    entry0 = longint'(table_bank_mem[active_bank][(index>ENTRIES-1)?ENTRIES-1 : index]);
    entry1 = longint'(table_bank_mem[active_bank][(index+1>ENTRIES-1)?ENTRIES-1 : index+1]);
    return entry0 + (((entry1 - entry0) * rest) >>> step_log2);
  endfunction

  // floor(amplitude x ratio / 32768) for a Q1.15 ratio
  function automatic longint decay_scaled(longint amplitude, longint ratio);
    longint product;
    product = amplitude * ratio;
    if (product >= 0) return product / DECAY_ONE;
    return -((-product + DECAY_ONE - 1) / DECAY_ONE);
  endfunction

  // E(j) inside the blanking, the decay moved by the phase
  function automatic longint moved_decay(int offset, longint phase);
    longint decay;
    longint neighbour;
    decay = decay_at(offset, int'(gate_set.decay_step));
    if (offset < 1 || phase == 0) return decay;
    if (phase > 0) begin
      neighbour = decay_at(offset - 1, int'(gate_set.decay_step));
    end else if (offset == int'(gate_set.bot_blank)) begin
      neighbour = decay;
    end else begin
      neighbour = decay_at(offset + 1, int'(gate_set.decay_step));
    end
    return decay + ((((phase < 0) ? -phase : phase) * (neighbour - decay)) >>> 8);
  endfunction

  function automatic longint lane_sample(int lane, int bin);
    return longint'((lane == LANE_GREEN) ? gate_y[bin] : gate_nir[bin]);
  endfunction

  // Corrected surface position of a lane from its samples (section 5.4)
  function automatic longint lane_pos(int lane);
    int     bin;
    longint left;
    longint peak;
    longint right;
    longint tail;
    longint tail_term;
    longint limit;
    longint num;
    longint den;
    longint frac;
    bin = gate_bin[lane];
    peak = lane_sample(lane, bin);
    left = (bin > 0) ? lane_sample(lane, bin - 1) : 0;
    right = (bin < S - 1) ? lane_sample(lane, bin + 1) : 0;
    tail_term = 0;
    limit = 128;
    if (lane == LANE_GREEN) begin
      limit = 255;
      tail = (bin + int'(gate_set.tail_distance) <= S - 1) ?
          longint'(gate_y[bin+int'(gate_set.tail_distance)]) : 0;
      tail_term = (longint'(gate_set.tail_weight) * tail) >>> 8;
    end
    num  = right - left - tail_term;
    den  = 2 * (2 * peak - left - right);
    frac = 0;
    if (bin != 0 && bin != S - 1 && den > 0) begin
      frac = (256 * ((num < 0) ? -num : num)) / den;
      if (frac > limit && lane == LANE_NIR) stat_nir_limit++;
      if (frac > limit) frac = limit;
      if (num < 0) frac = -frac;
    end
    return clamp_long(
        256 * longint'(bin) + frac + longint'(offset_value(
            gate_set.lane_offset[lane]
        )),
        0,
        longint'(POS_HIGH)
    );
  endfunction

  // --------------------------------------------------------------------------
  // Reference of the bottom search, whole gate at once
  // --------------------------------------------------------------------------

  function automatic bottom_result_t model_gate();
    bottom_result_t result;
    int             start;
    int             shift;
    int             lead;
    longint         neighbour;
    longint         amp;
    longint         amp_ref;
    int             ref_bin;
    longint         phase;
    longint         resid        [S];
    longint         threshold    [S];
    bit             above        [S];
    int             merged;
    int             first_bin;
    bit             open;
    int             gap;
    int             width;
    int             peak_bin;
    int             cand_bin     [$];
    int             cand_width   [$];
    int             kept_bin     [$];
    int             kept_width   [$];
    int             insert_at;
    int             chosen;
    int             chosen_width;
    int             conf;
    longint         left;
    longint         peak;
    longint         right;
    longint         num;
    longint         den;
    longint         frac;
    longint         pos;
    longint         pos_start;
    int             surface;
    longint         level;
    longint         fraction;
    longint         reference;

    result = '0;
    model_candidates = 0;
    model_merged = 0;
    model_peak = -1;
    model_resid_min = 0;
    model_scaled_over = 1'b0;
    model_fit_wide = 1'b0;
    model_lead_cut = 1'b0;
    model_neighbour = 0;
    model_rise_edge = -1;
    model_rise_fraction = 0;

    // Start rule, k bins ahead of the surface
    lead = int'(gate_set.decay_mode.lead);
    model_lead = lead;
    if (gate_has[LANE_NIR] && (!gate_has[LANE_GREEN]
        || gate_decision[LANE_NIR] <= gate_decision[LANE_GREEN] + NIR_WAIT)) begin
      shift = ((offset_value(gate_set.lane_offset[LANE_NIR]) -
                offset_value(gate_set.lane_offset[LANE_GREEN]) + 128) >>> 8) - lead;
      if (shift < -SHIFT_LIMIT && shift + lead >= -SHIFT_LIMIT) model_lead_cut = 1'b1;
      shift = clamp_int(shift, -SHIFT_LIMIT, SHIFT_LIMIT);
      start = clamp_int(gate_bin[LANE_NIR] + shift, 0, S - 1);
      model_start_lane = LANE_NIR;
    end else if (gate_has[LANE_GREEN]) begin
      start = (gate_bin[LANE_GREEN] - lead < 0) ? 0 : gate_bin[LANE_GREEN] - lead;
      model_start_lane = LANE_GREEN;
    end else begin
      model_start_lane = -1;
      return result;
    end
    model_start = start;
    result.start_edge = model_start_lane == LANE_GREEN && gate_has[LANE_NIR]
                        && gate_edge[LANE_GREEN];

    // Phase of the start, in 1/256 bin from bin s + k to the start lane's
    // surface
    phase = 0;
    if (gate_set.decay_mode.phase) begin
      phase = clamp_long(
          longint'(gate_pos[model_start_lane]) - 256 * longint'(start + lead)
          - longint'(offset_value(
              gate_set.lane_offset[LANE_GREEN]
          )),
          -255,
          255
      );
    end

    // A green start under LEAD and PHASE comes from the surface's rising
    // edge when bins m - 1 down to max(0, m - 6) hold one at or below h =
    // floor(y(m) / 4). The nearest such bin lies just before the edge bin e,
    // which is crossed phi / 256 bin before e, and the start's reference
    // lies 1209/256 bin after the crossing.
    if (model_start_lane == LANE_GREEN && lead > 0 && gate_set.decay_mode.phase) begin
      surface = gate_bin[LANE_GREEN];
      level   = floor_div(longint'(gate_y[surface]), 4);
      for (int bin = surface - 1; bin >= 0 && bin >= surface - RISE_SPAN; bin--) begin
        if (longint'(gate_y[bin]) <= level) begin
          model_rise_edge = bin + 1;
          break;
        end
      end
      if (model_rise_edge >= 0) begin
        fraction = floor_div(
            256 * (longint'(gate_y[model_rise_edge]) - level),
            longint'(gate_y[model_rise_edge]) - longint'(gate_y[model_rise_edge-1])
        );
        model_rise_fraction = (fraction > 255) ? 255 : fraction;
        reference = 256 * longint'(model_rise_edge) - model_rise_fraction + RISE_DISTANCE;
        start = int'(floor_div(reference, 256)) - lead;
        if (start > S - 1) start = S - 1;
        model_start = start;
        phase = clamp_long(reference - 256 * longint'(start + lead), -255, 255);
      end
    end
    model_phase = phase;

    // Start amplitude, read between s and its neighbour on the surface's side
    // when the start leads the surface and the phase mode is on
    amp = longint'(gate_y[start]);
    if (lead > 0 && gate_set.decay_mode.phase) begin
      neighbour = amp;
      if (phase > 0 && start < S - 1) begin
        neighbour = longint'(gate_y[start+1]);
        model_neighbour = 1;
      end else if (phase < 0 && start > 0) begin
        neighbour = longint'(gate_y[start-1]);
        model_neighbour = -1;
      end else if (phase != 0) begin
        model_neighbour = (phase < 0) ? -2 : 2;
      end
      amp = amp + ((((phase < 0) ? -phase : phase) * (neighbour - amp)) >>> 8);
    end
    amp = (amp < 0) ? 0 : amp;

    // Reference amplitude
    amp_ref = amp;
    if (gate_set.decay_mode.ref_level) begin
      ref_bin = start + int'(gate_set.bot_blank);
      amp_ref = (ref_bin > S - 1) ? 0 : (gate_y[ref_bin] < 0) ? 0 : longint'(gate_y[ref_bin]);
    end
    model_amp = amp;
    model_ref_amp = amp_ref;

    // Residual and threshold
    for (int bin = start; bin < S; bin++) begin
      int     offset;
      longint level;
      longint scaled;
      offset = bin - start;
      if (offset > int'(gate_set.bot_blank)) begin
        level  = amp_ref;
        scaled = decay_scaled(amp_ref, decay_at(offset, int'(gate_set.decay_step)));
      end else begin
        level  = amp;
        scaled = decay_scaled(amp, moved_decay(offset, phase));
      end
      resid[bin] = longint'(gate_y[bin]) - scaled;
      if (scaled > level) model_scaled_over = 1'b1;
      if (resid[bin] < model_resid_min) model_resid_min = resid[bin];
      threshold[bin] = (((longint'(gate_noise) * gate_gain[bin]) >> 12)
                        * longint'(gate_set.bot_factor)) >> 12;
      above[bin] = resid[bin] > threshold[bin];
    end

    // Merged width, above bins inside the blanking
    merged = 0;
    for (int bin = start + 1; bin <= start + int'(gate_set.bot_blank) && bin < S; bin++) begin
      if (above[bin]) merged++;
    end
    model_merged = merged;
    result.shallow = merged > int'(gate_set.shallow_limit);

    // Candidates
    first_bin = start + int'(gate_set.bot_blank) + 1;
    open = 1'b0;
    gap = 0;
    width = 0;
    peak_bin = 0;
    for (int bin = first_bin; bin < S; bin++) begin
      if (above[bin]) begin
        if (!open) begin
          open = 1'b1;
          width = 0;
          peak_bin = bin;
        end else if (resid[bin] > resid[peak_bin]) begin
          peak_bin = bin;
        end
        width = (width < 63) ? width + 1 : 63;
        gap   = 0;
      end else if (open) begin
        gap++;
        if (gap == 4) begin
          cand_bin.push_back(peak_bin);
          cand_width.push_back(width);
          open = 1'b0;
        end
      end
      if (bin == S - 1 && open) begin
        cand_bin.push_back(peak_bin);
        cand_width.push_back(width);
        open = 1'b0;
      end
    end
    model_candidates = cand_bin.size();

    // Eight strongest, earlier first among equals
    foreach (cand_bin[index]) begin
      insert_at = kept_bin.size();
      for (int rank = 0; rank < kept_bin.size(); rank++) begin
        if (resid[cand_bin[index]] > resid[kept_bin[rank]]) begin
          insert_at = rank;
          break;
        end
      end
      if (insert_at < KEPT) begin
        kept_bin.insert(insert_at, cand_bin[index]);
        kept_width.insert(insert_at, cand_width[index]);
        if (kept_bin.size() > KEPT) begin
          void'(kept_bin.pop_back());
          void'(kept_width.pop_back());
        end
      end
    end

    // Last passing candidate
    chosen = -1;
    chosen_width = 0;
    foreach (kept_bin[rank]) begin
      int candidate_conf;
      candidate_conf = (threshold[kept_bin[rank]] == 0) ? CONF_HIGH :
          int'(clamp_long((4 * resid[kept_bin[rank]]) / threshold[kept_bin[rank]], 0,
                          longint'(CONF_HIGH)));
      if (kept_width[rank] >= int'(gate_set.bot_width_min)
          && kept_width[rank] <= int'(gate_set.bot_width_max)
          && candidate_conf >= int'(gate_set.bot_conf_min) && kept_bin[rank] > chosen) begin
        chosen = kept_bin[rank];
        chosen_width = kept_width[rank];
      end
    end
    if (chosen < 0) begin
      return result;
    end

    // Fit, position and water path
    peak = resid[chosen];
    conf = (threshold[chosen] == 0) ? CONF_HIGH :
        int'(clamp_long((4 * peak) / threshold[chosen], 0, longint'(CONF_HIGH)));
    frac = 0;
    if (chosen != S - 1 && chosen != 0) begin
      left  = resid[chosen-1];
      right = resid[chosen+1];
      num   = right - left;
      den   = 2 * (2 * peak - left - right);
      if (den > 0) begin
        frac = clamp_long((256 * ((num < 0) ? -num : num)) / den, 0, 128);
        frac = (num < 0) ? -frac : frac;
      end
      model_fit_wide = left < RESID_WIDE || right < RESID_WIDE;
    end
    pos = 256 * longint'(chosen) + frac + longint'(offset_value(gate_set.lane_offset[LANE_GREEN]));
    pos = clamp_long(pos, 0, longint'(POS_HIGH));
    pos_start = longint'(gate_pos[model_start_lane]);
    model_peak = chosen;

    result.found = 1'b1;
    result.edge_hit = chosen - 1 - FILTER_LEAD < 0 || chosen + 1 + FILTER_LAG > S - 1;
    result.pos = POS_W'(pos);
    result.amp = FILT_W'(peak);
    result.width = WIDTH_W'(chosen_width);
    result.conf = CONF_W'(conf);
    result.water_path = WATER_PATH_W'(clamp_long(pos - pos_start, 0, WATER_HIGH));
    if (frac > 0) stat_frac_pos++;
    if (frac < 0) stat_frac_neg++;
    if (pos - pos_start < 0 || pos - pos_start > longint'(WATER_HIGH)) stat_water_clamp++;
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Decay table access
  // --------------------------------------------------------------------------

  task automatic table_access(input bit write, input int address, input logic [31:0] data,
                              output logic [31:0] read_data);
    regs_bottom_table_req.req   = 1'b1;
    regs_bottom_table_req.we    = write;
    regs_bottom_table_req.addr  = TABLE_ADDR_W'(address);
    regs_bottom_table_req.wdata = data;
    do begin
      @(negedge clk);
    end while (!bottom_regs_table_rsp.ack);
    // The request stays until the acknowledge has been sampled
    read_data = bottom_regs_table_rsp.rdata;
    @(negedge clk);
    regs_bottom_table_req = '0;
  endtask

  // Writes the inactive bank, reads part of it back, then swaps banks
  task automatic load_table(input table_e kind, input int scale);
    int          entry     [ENTRIES];
    logic [31:0] read_data;
    int          inactive;
    inactive = int'(!active_bank);
    for (int index = 0; index < ENTRIES; index++) begin
      case (kind)
        TABLE_ZERO:   entry[index] = 0;
        TABLE_FULL:   entry[index] = 65535;
        TABLE_RANDOM: entry[index] = int'($urandom_range(0, 65535));
        TABLE_STEPS:  entry[index] = (index % 2 == 0) ? 65535 : int'($urandom_range(0, 4000));
        default:      entry[index] = exp_entry(index, scale);
      endcase
    end
    for (int word = 0; word < ENTRIES / 2; word++) begin
      table_access(1'b1, word, {16'(entry[2*word+1]), 16'(entry[2*word])}, read_data);
      table_bank_mem[inactive][2*word]   = entry[2*word];
      table_bank_mem[inactive][2*word+1] = entry[2*word+1];
    end
    for (int check = 0; check < 8; check++) begin
      int word;
      word = rand_range(0, ENTRIES / 2 - 1);
      table_access(1'b0, word, '0, read_data);
      if (read_data !== {16'(entry[2*word+1]), 16'(entry[2*word])}) begin
        errors++;
        $error("tb_bottom: table word %0d reads %h", word, read_data);
      end
    end
    @(negedge clk);
    active_bank = !active_bank;
    regs_bottom_table_bank = active_bank;
    @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Gate building
  // --------------------------------------------------------------------------

  task automatic new_gate();
    gate_set = '0;
    gate_set.bot_blank = BLANK_W'(16);
    gate_set.bot_factor = FACTOR_W'(1024);
    gate_set.bot_width_min = WIDTH_W'(1);
    gate_set.bot_width_max = WIDTH_W'(63);
    gate_set.bot_conf_min = '0;
    gate_set.shallow_limit = 8'd32;
    gate_set.decay_step = 2'($urandom_range(0, 3));
    gate_set.lane_offset[LANE_GREEN] = OFFSET_W'(rand_range(-300, 300));
    gate_set.lane_offset[LANE_NIR] = OFFSET_W'(rand_range(-300, 300));
    // Fields the unit does not read
    gate_set.surf_factor = $urandom;
    gate_set.gain_step = 2'($urandom);
    gate_set.track_target = POS_W'($urandom);
    gate_noise = rand_range(0, 400);
    gate_set.tail_weight = TAIL_WEIGHT_W'($urandom);
    gate_set.tail_distance = TAIL_DISTANCE_W'($urandom);
    for (int bin = 0; bin < S; bin++) begin
      gate_y[bin] = rand_range(-60, 60);
      gate_nir[bin] = rand_range(-60, 60);
      gate_gain[bin] = 4096;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      gate_has[lane] = 1'b0;
      gate_edge[lane] = $urandom_range(0, 1) == 0;
      gate_bin[lane] = 0;
      gate_decision[lane] = 0;
      gate_pos[lane] = rand_range(0, POS_HIGH);
    end
    gate_reset_at = -1;
    gate_scramble = $urandom_range(0, 3) == 0;
  endtask

  // A lane decision with its surface bin window bins before it at most
  task automatic set_surface(input int lane, input int bin, input int decision);
    gate_has[lane] = 1'b1;
    gate_bin[lane] = clamp_int(bin, 0, S - 1);
    gate_decision[lane] = clamp_int(decision, gate_bin[lane], S - 1);
    if (gate_decision[lane] - gate_bin[lane] > WINDOW_SPAN) begin
      gate_bin[lane] = gate_decision[lane] - WINDOW_SPAN;
    end
    // Most surface positions lie near the surface bin, so the water path is
    // mostly inside its range
    if ($urandom_range(0, 9) != 0) begin
      gate_pos[lane] = clamp_int(256 * gate_bin[lane] + rand_range(-400, 400), 0, POS_HIGH);
    end
  endtask

  // A threshold of exactly level in every bin: gain 1.0, factor 16.0
  task automatic flat_threshold(input int level);
    gate_noise = level;
    gate_set.bot_factor = FACTOR_W'(4096);
    for (int bin = 0; bin < S; bin++) begin
      gate_gain[bin] = 4096;
    end
  endtask

  task automatic fill(input int first, input int count, input int value);
    for (int bin = first; bin < first + count && bin < S; bin++) begin
      if (bin >= 0) gate_y[bin] = value;
    end
  endtask

  task automatic add_pulse(input int center, input int height, input real sigma);
    for (int bin = center - 6 * int'(sigma) - 1; bin <= center + 6 * int'(sigma) + 1; bin++) begin
      if (bin >= 0 && bin < S) begin
        real value;
        value = real'(gate_y[bin]) +
            real'(height) * $exp(-(real'(bin - center) ** 2) / (2.0 * sigma * sigma));
        gate_y[bin] = int'(clamp_long(longint'(value), longint'(FILT_LOW), longint'(FILT_HIGH)));
      end
    end
  endtask

  // Pulse centred between bins, in either lane
  task automatic add_lane_pulse(input int lane, input real center, input int height,
                                input real sigma);
    for (
        int bin = int'(center) - 6 * int'(sigma) - 2;
        bin <= int'(center) + 6 * int'(sigma) + 2;
        bin++
    ) begin
      if (bin >= 0 && bin < S) begin
        real    value;
        longint level;
        value = real'(height) * $exp(-((real'(bin) - center) ** 2) / (2.0 * sigma * sigma));
        level = longint'(lane_sample(lane, bin)) + longint'(value);
        level = clamp_long(level, longint'(FILT_LOW), longint'(FILT_HIGH));
        if (lane == LANE_GREEN) gate_y[bin] = int'(level);
        else gate_nir[bin] = int'(level);
      end
    end
  endtask

  // Exponential decay from a ratio of 1 at offset 0
  function automatic int exp_entry(int index, int scale);
    real value;
    value = real'(DECAY_ONE) * $exp(-real'(index) / real'(scale));
    return int'(value);
  endfunction

  // Exponential backscatter as an exponential table of this scale describes
  // it, whatever table is loaded
  task automatic add_exp_backscatter(input int start, input int height, input int scale,
                                     input int step_log2);
    for (int bin = start; bin < S; bin++) begin
      int     distance;
      int     index;
      int     rest;
      longint entry0;
      longint entry1;
      longint decay;
      longint value;
      distance    = bin - start;
      index       = distance >> step_log2;
      rest        = distance - (index << step_log2);
      entry0      = longint'(exp_entry((index > ENTRIES - 1) ? ENTRIES - 1 : index, scale));
      entry1      = longint'(exp_entry((index + 1 > ENTRIES - 1) ? ENTRIES - 1 : index + 1, scale));
      decay       = entry0 + (((entry1 - entry0) * rest) >>> step_log2);
      value       = longint'(gate_y[bin]) + decay_scaled(longint'(height), decay);
      gate_y[bin] = int'(clamp_long(value, longint'(FILT_LOW), longint'(FILT_HIGH)));
    end
  endtask

  // Volume backscatter from the start on, as the decay table describes it
  task automatic add_backscatter(input int start, input int height, input int step_log2);
    for (int bin = start; bin < S; bin++) begin
      longint value;
      value = longint'(gate_y[bin]) +
          decay_scaled(longint'(height), decay_at(bin - start, step_log2));
      gate_y[bin] = int'(clamp_long(value, longint'(FILT_LOW), longint'(FILT_HIGH)));
    end
  endtask

  // --------------------------------------------------------------------------
  // Gate driver and result check
  // --------------------------------------------------------------------------

  function automatic logic [RANDOM_W-1:0] random_bits();
    logic [RANDOM_W-1:0] value;
    for (int word = 0; word < RANDOM_W / 32; word++) begin
      value[32*word+:32] = $urandom;
    end
    return value;
  endfunction

  // Fields the unit must not read carry new random values in every gate
  task automatic new_junk();
    logic [RANDOM_W-1:0] value;
    value = random_bits();
    junk_beat = value[$bits(filt_beat_t)-1:0];
    value = random_bits();
    junk_desc = value[$bits(lane_desc_t)-1:0];
    value = random_bits();
    junk_result = value[$bits(surf_result_t)-1:0];
    value = random_bits();
    junk_settings = value[$bits(proc_set_t)-1:0];
  endtask

  task automatic drive_idle();
    mfilt_bottom_valid = 1'b0;
    mfilt_bottom_beat  = junk_beat;
    mfilt_bottom_desc  = junk_desc;
    surf_bottom_start  = '0;
    surf_bottom_valid  = 1'b0;
    surf_bottom_result = junk_result;
  endtask

  task automatic check_quiet(input string where);
    if (bottom_regs_valid !== 1'b0) begin
      errors++;
      $error("tb_bottom: result %s", where);
    end
  endtask

  task automatic idle(input int cycles);
    for (int count = 0; count < cycles; count++) begin
      drive_idle();
      @(negedge clk);
      check_quiet("between gates");
    end
  endtask

  task automatic compare_result(input bottom_result_t expected);
    results_checked++;
    if (bottom_regs_result !== expected) begin
      errors++;
      $error("tb_bottom: gate %0d result differs, start lane %0d, %0d candidates", gates_run,
             model_start_lane, model_candidates);
      $display("  field       got        expected");
      $display("  found       %0d          %0d", bottom_regs_result.found, expected.found);
      $display("  edge_hit    %0d          %0d", bottom_regs_result.edge_hit, expected.edge_hit);
      $display("  shallow     %0d          %0d", bottom_regs_result.shallow, expected.shallow);
      $display("  pos         %0d          %0d", bottom_regs_result.pos, expected.pos);
      $display("  amp         %0d          %0d", bottom_regs_result.amp, expected.amp);
      $display("  width       %0d          %0d", bottom_regs_result.width, expected.width);
      $display("  conf        %0d          %0d", bottom_regs_result.conf, expected.conf);
      $display("  water_path  %0d          %0d", bottom_regs_result.water_path,
               expected.water_path);
    end
  endtask

  // Gates whose result or merged width changes with a mode, so the modes
  // are seen to act
  task automatic count_mode_effect(input bottom_result_t expected);
    decay_mode_t    mode;
    bottom_result_t other;
    int             merged;
    int             frac_pos;
    int             frac_neg;
    int             water_clamp;
    if (model_start_lane < 0) return;
    mode = gate_set.decay_mode;
    frac_pos = stat_frac_pos;
    frac_neg = stat_frac_neg;
    water_clamp = stat_water_clamp;
    merged = model_merged;
    if (mode.phase) begin
      gate_set.decay_mode.phase = 1'b0;
      other = model_gate();
      if (other != expected || model_merged != merged) stat_phase_changes++;
    end
    gate_set.decay_mode = mode;
    if (mode.ref_level) begin
      gate_set.decay_mode.ref_level = 1'b0;
      other = model_gate();
      if (other != expected || model_merged != merged) stat_ref_changes++;
    end
    gate_set.decay_mode = mode;
    void'(model_gate());
    stat_frac_pos = frac_pos;
    stat_frac_neg = frac_neg;
    stat_water_clamp = water_clamp;
  endtask

  // Starts from the rising edge and the starts beside them that keep the
  // rule without it
  task automatic count_rise();
    int     lead;
    bit     rise_mode;
    int     surface;
    longint level;
    lead = int'(gate_set.decay_mode.lead);
    rise_mode = lead > 0 && gate_set.decay_mode.phase;
    surface = gate_bin[LANE_GREEN];
    if (model_start_lane == LANE_GREEN && rise_mode) begin
      if (model_rise_edge >= 0) begin
        stat_rise_lead[lead]++;
        stat_rise_gap[surface-model_rise_edge]++;
        level = floor_div(longint'(gate_y[surface]), 4);
        if (longint'(gate_y[model_rise_edge-1]) == level) stat_rise_phi_full++;
        if (model_rise_fraction > RISE_DISTANCE % 256) begin
          stat_rise_borrow++;
        end else begin
          stat_rise_whole++;
        end
        if ((256 * model_rise_edge - int'(model_rise_fraction) + RISE_DISTANCE) / 256 - lead
            > S - 1) begin
          stat_rise_held++;
          if (model_phase < 255) stat_rise_held_phi++;
        end
        if (gate_decision[LANE_GREEN] >= S - BEAT_SAMPLES) stat_rise_last_beat++;
      end else if (surface == 0) begin
        stat_rise_first_bin++;
      end else if (surface < RISE_SPAN) begin
        stat_rise_clipped++;
      end else begin
        stat_rise_far++;
      end
    end
    if (model_start_lane == LANE_NIR && rise_mode && gate_has[LANE_GREEN]) stat_rise_nir++;
    if (model_start_lane == LANE_GREEN && lead > 0 && !gate_set.decay_mode.phase) begin
      stat_rise_phase_off++;
    end
    if (model_start_lane == LANE_GREEN && lead == 0 && gate_set.decay_mode.phase) begin
      stat_rise_lead_off++;
    end
  endtask

  task automatic run_gate();
    bottom_result_t expected;
    int             due;
    bit             in_reset;
    bit             was_reset;
    int             reset_release;

    // The surface search reports a surface only above its threshold, which
    // is never negative. The rising-edge start relies on y(m) > 0, so gates
    // that use it keep that.
    if (gate_has[LANE_GREEN] && gate_set.decay_mode.phase && gate_set.decay_mode.lead != 0
        && gate_y[gate_bin[LANE_GREEN]] < 1) begin
      gate_y[gate_bin[LANE_GREEN]] = rand_range(1, 5000);
    end

    // The phase reads the start lane's position, so it comes from the
    // samples as the surface unit computes it
    if (gate_set.decay_mode.phase) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (gate_has[lane]) gate_pos[lane] = int'(lane_pos(lane));
      end
    end
    expected = model_gate();
    due = BEATS - 1 + BOTTOM_LATENCY;
    stat_mode[{gate_set.decay_mode.phase, gate_set.decay_mode.ref_level}]++;
    if (model_start_lane >= 0 && gate_set.decay_mode.phase) begin
      if (model_phase > 0) stat_phase_pos++;
      if (model_phase < 0) stat_phase_neg++;
      if (model_phase == 0) stat_phase_zero++;
    end
    if (model_start_lane >= 0 && gate_set.decay_mode != '0
        && int'(gate_bin[model_start_lane]) + int'(gate_set.bot_blank) >= S - 2) begin
      stat_blank_end++;
    end
    if (model_start_lane >= 0 && gate_set.decay_mode.ref_level
        && model_ref_amp == 0 && model_amp != 0) begin
      stat_ref_outside++;
    end
    if (model_start_lane >= 0) begin
      stat_lead[model_lead]++;
      if (model_lead_cut) stat_lead_held++;
      if (model_start_lane == LANE_GREEN && gate_bin[LANE_GREEN] < model_lead) begin
        stat_lead_green_low++;
      end
      if (model_lead > 0 && gate_set.decay_mode.phase) begin
        if (model_neighbour == 1) stat_lead_next++;
        if (model_neighbour == -1) stat_lead_previous++;
        if (model_neighbour == 2) stat_lead_gate_high++;
        if (model_neighbour == -2) stat_lead_gate_low++;
        if (model_phase == 0) stat_lead_flat++;
        if (model_amp != ((gate_y[model_start] < 0) ? 0 : longint'(gate_y[model_start]))) begin
          stat_lead_moved++;
        end
        if (gate_y[model_start] < 0 && model_amp > 0) stat_lead_negative++;
      end
    end
    count_rise();
    count_mode_effect(expected);
    gates_run++;
    stat_step[gate_set.decay_step]++;
    if (model_start_lane < 0) stat_no_start++;
    if (model_start_lane == LANE_NIR) stat_nir++;
    if (model_start_lane == LANE_GREEN) stat_green++;
    if (expected.start_edge) stat_start_edge++;
    if (model_candidates > KEPT) stat_overflow++;
    if (model_scaled_over) stat_scaled_over++;
    if (model_resid_min < RESID_WIDE) stat_resid_wide++;

    // Settings are in place a few cycles before the first beat
    new_junk();
    regs_bottom_settings = gate_set;
    idle(3);

    in_reset = 1'b0;
    was_reset = 1'b0;
    reset_release = 0;
    for (int step = 0; step < RUN_CYCLES; step++) begin
      drive_idle();
      if (step == gate_reset_at) begin
        rst_n = 1'b0;
        in_reset = 1'b1;
        was_reset = 1'b1;
        reset_release = step + rand_range(1, 4);
        stat_resets++;
      end else if (in_reset && step == reset_release) begin
        rst_n = 1'b1;
        in_reset = 1'b0;
      end

      if (step < BEATS && !was_reset) begin
        mfilt_bottom_valid = 1'b1;
        mfilt_bottom_beat.first = step == 0;
        mfilt_bottom_beat.last = step == BEATS - 1;
        for (int slot = 0; slot < BEAT_SAMPLES; slot++) begin
          mfilt_bottom_beat.sample[LANE_GREEN][slot] = FILT_W'(gate_y[4*step+slot]);
          mfilt_bottom_beat.sample[LANE_NIR][slot] = FILT_W'(gate_nir[4*step+slot]);
          mfilt_bottom_beat.green_gain[slot] = GAIN_W'(gate_gain[4*step+slot]);
        end
        if (step == 0) begin
          mfilt_bottom_desc.noise[LANE_GREEN] = LANE_NOISE_W'(gate_noise);
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (gate_has[lane] && !was_reset
            && step == gate_decision[lane] / BEAT_SAMPLES + SURF_START_LATENCY) begin
          surf_bottom_start[lane].valid = 1'b1;
          surf_bottom_start[lane].bin = BIN_W'(gate_bin[lane]);
          surf_bottom_start[lane].decision_bin = BIN_W'(gate_decision[lane]);
        end
      end
      if (step == BEATS - 1 + SURF_RESULT_LATENCY && !was_reset) begin
        surf_bottom_valid = 1'b1;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          surf_bottom_result.lane[lane].pos = POS_W'(gate_pos[lane]);
          surf_bottom_result.lane[lane].found = gate_has[lane];
          surf_bottom_result.lane[lane].bin = BIN_W'(gate_bin[lane]);
          surf_bottom_result.lane[lane].edge_hit = gate_edge[lane] && gate_has[lane];
        end
        surf_bottom_result.use_nir = gate_has[LANE_NIR];
      end

      // Settings written during a gate must not reach it
      if (gate_scramble && step == 1) begin
        regs_bottom_settings = junk_settings;
      end

      // The outputs seen now belong to the cycle after the one just driven
      @(negedge clk);

      // The start amplitude reaches the results only through the residuals,
      // and not at all when s is the gate's last bin, so the start bin's
      // amplitude at the residual unit is compared with the model's A
      if (!was_reset && model_start_lane >= 0 && u_dut.line_resid_valid
          && int'(u_dut.line_resid_beat) == model_start / BEAT_SAMPLES) begin
        amps_checked++;
        if (longint'(u_dut.line_resid_amp[model_start%BEAT_SAMPLES]) != model_amp) begin
          errors++;
          $error("tb_bottom: gate %0d start amplitude %0d, expected %0d (s %0d, k %0d, p %0d)",
                 gates_run, u_dut.line_resid_amp[model_start%BEAT_SAMPLES], model_amp, model_start,
                 model_lead, model_phase);
        end
      end
      if (step + 1 == due && !was_reset) begin
        if (bottom_regs_valid !== 1'b1) begin
          errors++;
          $error("tb_bottom: gate %0d has no result %0d cycles after its last beat", gates_run,
                 BOTTOM_LATENCY);
        end else begin
          compare_result(expected);
          if (expected.found) stat_found++;
          else if (model_start_lane >= 0) stat_no_bottom++;
          if (expected.shallow) stat_shallow++;
          if (expected.edge_hit) stat_edge++;
          if (expected.found && expected.edge_hit && model_peak < S / 2) stat_edge_start++;
          if (expected.found && expected.edge_hit && model_peak >= S / 2) stat_edge_end++;
          if (expected.found && model_peak == FILTER_LEAD + 1) stat_inner_first++;
          if (expected.found && model_peak == S - FILTER_LAG - 2) stat_inner_last++;
          if (expected.found && int'(expected.conf) == CONF_HIGH) stat_conf_full++;
          if (expected.found && model_fit_wide) stat_fit_wide++;
        end
      end else begin
        check_quiet($sformatf("at step %0d of gate %0d", step, gates_run));
      end
    end
    if (in_reset) begin
      rst_n = 1'b1;
    end
    regs_bottom_settings = gate_set;
    idle(rand_range(GATE_SPACING - BOTTOM_LATENCY, GATE_SPACING + 40));
  endtask

  // --------------------------------------------------------------------------
  // Directed gates
  // --------------------------------------------------------------------------

  // Residual equal to the samples with a zero table loaded: flat threshold,
  // green start
  task automatic plain_residual(input int start, input int blank, input int level);
    new_gate();
    flat_threshold(level);
    for (int bin = 0; bin < S; bin++) begin
      gate_y[bin] = rand_range(-level, level / 2);
    end
    gate_set.bot_blank = BLANK_W'(blank);
    set_surface(LANE_GREEN, start, start + 4);
  endtask

  // DR-8: two and three narrow runs meeting in one beat merge
  task automatic test_narrow_runs();
    // Above bins of one beat, bit i for slot i
    int patterns[6] = '{5, 10, 9, 11, 13, 6};
    for (int round = 0; round < 6; round++) begin
      int beat;
      plain_residual(8, 2, 100);
      beat = 6;
      for (int index = 0; index < 6; index++) begin
        for (int slot = 0; slot < 4; slot++) begin
          if (patterns[(index+round)%6][slot]) gate_y[4*beat+slot] = 150 + 10 * index + slot;
        end
        // A run ending the beat before, so three runs meet in this one
        if (index % 2 == 1) gate_y[4*beat-1] = 140 + index;
        beat += 3;
      end
      gate_set.bot_width_min = WIDTH_W'(rand_range(1, 3));
      run_gate();
    end
  endtask

  // Runs across 1 to 3 bin gaps merge, 4 and more do not
  task automatic test_gaps();
    for (int round = 0; round < 8; round++) begin
      int bin;
      plain_residual(rand_range(0, 40), rand_range(0, 6), 200);
      bin = 80 + rand_range(0, 3);
      for (int gap = 1; gap <= 6; gap++) begin
        fill(bin, rand_range(1, 3), 300 + 17 * gap);
        bin += 3 + gap;
        fill(bin, rand_range(1, 2), 280 + 13 * gap);
        bin += 2 + rand_range(4, 9);
      end
      gate_set.bot_width_min = WIDTH_W'(rand_range(1, 4));
      gate_set.bot_width_max = WIDTH_W'(rand_range(3, 63));
      run_gate();
    end
  endtask

  // More than eight candidates, with equal amplitudes among them
  task automatic test_overflow();
    for (int round = 0; round < 8; round++) begin
      int bin;
      int count;
      plain_residual(rand_range(0, 30), rand_range(0, 20), 100);
      bin   = 60;
      count = rand_range(9, 40);
      for (int index = 0; index < count && bin < S - 8; index++) begin
        int height;
        height = (round % 2 == 0) ? 200 + 50 * rand_range(0, 4) : rand_range(101, 5000);
        fill(bin, rand_range(1, 5), height);
        gate_y[bin+rand_range(0, 1)] = height + rand_range(0, 1);
        bin += rand_range(10, S / (count + 2));
      end
      gate_set.bot_width_min = WIDTH_W'(rand_range(1, 3));
      gate_set.bot_width_max = WIDTH_W'(rand_range(2, 6));
      gate_set.bot_conf_min  = CONF_W'(rand_range(0, 20));
      run_gate();
    end
  endtask

  // Candidates at the gate end: open at the last bin, two closes in the
  // last beat, maximum in the last bin and one before it
  task automatic test_gate_end();
    for (int round = 0; round < 8; round++) begin
      plain_residual(rand_range(0, S - 200), rand_range(0, 40), 100);
      fill(S - 60, 3, 400);
      case (round % 4)
        0: begin
          for (int bin = S - 7; bin < S; bin++) gate_y[bin] = 300 + 10 * (bin - (S - 7));
        end
        1: begin
          fill(S - 8, 3, 700);
          fill(S - 3, 3, rand_range(150, 900));
        end
        2: begin
          fill(S - 6, 4, 500);
          gate_y[S-2] = 800;
          gate_y[S-1] = rand_range(100, 700);
        end
        default: begin
          fill(S - 5, 1, 650);
          gate_y[S-1] = 900;
        end
      endcase
      gate_set.bot_width_min = WIDTH_W'(1);
      run_gate();
    end
  endtask

  // Bottoms whose fit reads a bin with filter support outside the gate, at
  // both ends, and the first and last bins clear of it
  task automatic test_edge_bins();
    int peaks[12] = '{1, 2, 6, 11, 12, 13, -14, -13, -12, -6, -2, -1};
    foreach (peaks[index]) begin
      int peak;
      peak = (peaks[index] < 0) ? S + peaks[index] : peaks[index];
      if (peak < S / 2) begin
        plain_residual(0, 0, 100);
        gate_set.bot_blank = BLANK_W'(rand_range(0, peak - 1));
      end else begin
        plain_residual(rand_range(0, S - 200), rand_range(0, 40), 100);
      end
      fill(peak - 1, 3, rand_range(200, 600));
      gate_y[peak] = 900;
      gate_set.bot_width_min = WIDTH_W'(1);
      run_gate();
    end
  endtask

  // Runs inside the blanking are ignored, and the region may start mid-beat
  task automatic test_blanking();
    int blanks[6] = '{0, 1, 3, 17, 200, 1023};
    foreach (blanks[index]) begin
      int start;
      start = rand_range(0, 60);
      plain_residual(start, blanks[index], 100);
      for (int bin = start; bin < S; bin += rand_range(6, 40)) begin
        fill(bin, rand_range(1, 4), rand_range(101, 3000));
      end
      run_gate();
    end
  endtask

  // DR-9: the NIR lane decides, the green surface is weak or missing, and
  // the start moves by the lane offsets
  task automatic test_nir_start();
    int offsets[8] = '{0, 127, 128, -129, 4096, -4096, 20000, -20000};
    foreach (offsets[index]) begin
      int surface;
      surface = (index % 3 == 0) ?
          rand_range(0, 12) : (index % 3 == 1) ? rand_range(S - 20, S - 1) : rand_range(40, S - 60);
      new_gate();
      flat_threshold(150);
      gate_set.bot_blank = BLANK_W'(rand_range(0, 10));
      gate_set.lane_offset[LANE_GREEN] = OFFSET_W'(rand_range(-200, 200));
      gate_set.lane_offset[LANE_NIR] =
          OFFSET_W'(offset_value(gate_set.lane_offset[LANE_GREEN]) + offsets[index]);
      gate_set.decay_mode.lead = LEAD_W'($urandom_range(0, LEAD_MAX));
      set_surface(LANE_NIR, surface, surface + rand_range(0, 31));
      if (index % 2 == 1) begin
        set_surface(LANE_GREEN, surface + rand_range(0, 40), surface + rand_range(40, 60));
      end
      add_pulse(surface, 2000, 2.0);
      add_pulse(surface + rand_range(30, 80), 900, 2.0);
      run_gate();
    end
  endtask

  // Green start when the NIR lane has none, decides late, or decides right
  // at the end of the wait
  task automatic test_green_fallback();
    for (int round = 0; round < 12; round++) begin
      int green_decision;
      new_gate();
      flat_threshold(150);
      gate_set.bot_blank = BLANK_W'(rand_range(0, 10));
      green_decision = rand_range(40, S - 40);
      gate_set.decay_mode.lead = LEAD_W'($urandom_range(0, LEAD_MAX));
      set_surface(LANE_GREEN, green_decision - rand_range(0, 31), green_decision);
      case (round % 4)
        0: ;
        1: set_surface(LANE_NIR, green_decision + 16 - rand_range(0, 20), green_decision + 16);
        2: set_surface(LANE_NIR, green_decision + 17 - rand_range(0, 20), green_decision + 17);
        default: begin
          int late;
          late = green_decision + rand_range(10, 24);
          set_surface(LANE_NIR, late - rand_range(0, 31), late);
        end
      endcase
      add_pulse(gate_bin[LANE_GREEN] + 60, 1200, 1.5);
      run_gate();
    end
  endtask

  // Starts as early as the rule allows before the decision that makes them
  task automatic test_early_start();
    for (int round = 0; round < 16; round++) begin
      int decision;
      new_gate();
      flat_threshold(120);
      gate_set.bot_blank = BLANK_W'(rand_range(0, 2));
      decision = (round < 8) ? 48 + (round >> 1) + 8 * (round & 1) : S - 4 + (round >> 1) % 4;
      if (round % 2 == 0) begin
        // NIR start 47 bins ahead of its decision
        gate_set.lane_offset[LANE_GREEN] = '0;
        gate_set.lane_offset[LANE_NIR]   = OFFSET_W'(-16 * 256);
        set_surface(LANE_NIR, decision - 31, decision);
        gate_set.decay_mode.lead = LEAD_W'($urandom_range(0, LEAD_MAX));
      end else begin
        // Green start, waiting 16 bins for the NIR lane, and the longest lead
        set_surface(LANE_GREEN, decision - 31, decision);
        gate_set.decay_mode.lead = LEAD_W'(LEAD_MAX);
      end
      gate_set.decay_mode.phase = round % 4 < 2;
      add_pulse(decision - 31, 3000, 1.0);
      add_pulse(decision - 20, 700, 1.0);
      run_gate();
    end
  endtask

  // DR-14: turbid water described by the decay table leaves no residual, and
  // a return merged into the surface is flagged
  task automatic test_shallow();
    for (int round = 0; round < 18; round++) begin
      int start;
      int height;
      int scale;
      int blank;
      bit matched;
      bit merged_return;
      new_gate();
      scale = rand_range(20, 300);
      matched = round % 3 != 0;
      merged_return = round % 3 == 2;
      load_table(matched ? TABLE_EXP : TABLE_ZERO, scale);
      gate_set.decay_step = 2'(round % 4);
      gate_noise = rand_range(50, 200);
      gate_set.bot_factor = FACTOR_W'(rand_range(600, 1600));
      // The threshold stays above the +-30 of the baseline bins, so that only
      // a residual of the backscatter or a return can widen the merged run
      if (int'(gate_set.bot_factor) * gate_noise < 31 * 4096) begin
        gate_set.bot_factor = FACTOR_W'((31 * 4096 + gate_noise - 1) / gate_noise);
      end
      blank = rand_range(8, 60);
      gate_set.bot_blank = BLANK_W'(blank);
      gate_set.shallow_limit = 8'(rand_range(0, 4));
      start = rand_range(20, S / 3);
      height = rand_range(20000, 200000);
      for (int bin = 0; bin < S; bin++) begin
        gate_y[bin] = rand_range(-30, 30);
      end
      // The same backscatter in every round, removed only by the matched table
      add_exp_backscatter(start, height, scale, int'(gate_set.decay_step));
      if (merged_return) add_pulse(start + rand_range(4, blank - 3), height / 4, 2.0);
      add_pulse(start + blank + rand_range(20, 200), rand_range(2000, 20000), 2.0);
      set_surface(LANE_GREEN, start, start + rand_range(0, 20));
      run_gate();
      if (model_merged > int'(gate_set.shallow_limit)) begin
        if (!matched) stat_shallow_turbid++;
        if (merged_return) stat_shallow_merged++;
      end else if (matched && !merged_return) begin
        stat_clear_turbid++;
      end
    end
  endtask

  // Merged width at the edges of the blanking and exactly at the limit
  task automatic test_merged_width();
    load_table(TABLE_ZERO, 1);
    for (int round = 0; round < 8; round++) begin
      int start;
      int blank;
      int count;
      start = rand_range(0, 200);
      blank = rand_range(2, 20);
      plain_residual(start, blank, 100);
      for (int bin = start; bin <= start + blank + 1; bin++) begin
        gate_y[bin] = rand_range(-100, 100);
      end
      gate_y[start] = rand_range(101, 5000);
      gate_y[start+blank+1] = rand_range(101, 5000);
      gate_y[start+blank] = (round % 2 == 0) ? 500 : 50;
      gate_y[start+1] = (round % 4 < 2) ? 400 : 40;
      count = 0;
      for (int bin = start + 1; bin <= start + blank; bin++) begin
        if (gate_y[bin] > 100) count++;
      end
      gate_set.shallow_limit = 8'(count - (round % 3 == 0 ? 1 : 0));
      run_gate();
    end

    // More above bins in the blanking than the largest limit
    for (int round = 0; round < 2; round++) begin
      plain_residual(rand_range(0, 40), rand_range(300, 1023), 100);
      fill(gate_bin[LANE_GREEN] + 1, int'(gate_set.bot_blank), rand_range(101, 3000));
      gate_set.shallow_limit = 8'd255;
      run_gate();
    end
  endtask

  // No lane has a surface: every field is 0, whatever the samples hold
  task automatic test_no_surface();
    for (int round = 0; round < 4; round++) begin
      random_gate();
      gate_has[LANE_GREEN] = 1'b0;
      gate_has[LANE_NIR]   = 1'b0;
      run_gate();
    end
  endtask

  // Confidence and width limits, zero thresholds and full-scale samples
  task automatic test_limits();
    for (int round = 0; round < 16; round++) begin
      int start;
      new_gate();
      start = rand_range(0, 100);
      set_surface((round % 2 == 1) ? LANE_GREEN : LANE_NIR, start, start + rand_range(0, 31));
      gate_set.bot_blank = BLANK_W'(rand_range(0, 30));
      gate_noise = (round % 4 == 0) ? 0 : rand_range(0, 2 ** LANE_NOISE_W - 1);
      gate_set.bot_factor = (round % 4 == 1) ? '0 : FACTOR_W'($urandom);
      for (int bin = 0; bin < S; bin++) begin
        gate_gain[bin] = (round % 4 == 2) ? 0 : rand_range(0, 65535);
        gate_y[bin] = (round % 3 == 0) ? rand_range(FILT_LOW, FILT_HIGH) : rand_range(-1000, 1000);
      end
      for (int index = 0; index < 12; index++) begin
        add_pulse(rand_range(start, S - 1), rand_range(-FILT_HIGH, FILT_HIGH), 1.5);
      end
      gate_y[start] = (round % 5 == 0) ? FILT_HIGH : gate_y[start];
      gate_set.bot_conf_min = CONF_W'($urandom);
      gate_set.bot_width_min = WIDTH_W'($urandom);
      gate_set.bot_width_max = WIDTH_W'($urandom);
      gate_set.shallow_limit = 8'($urandom);
      run_gate();
    end
  endtask

  // Confidence and width exactly at their limits on the last candidate
  task automatic test_limit_edges();
    for (int round = 0; round < 12; round++) begin
      int bin;
      int conf_limit;
      int width_limit;
      plain_residual(rand_range(0, 20), rand_range(0, 4), 100);
      conf_limit = rand_range(5, 31);
      width_limit = rand_range(1, 5);
      bin = 60;
      for (int index = 0; index < 5; index++) begin
        fill(bin, width_limit, 25 * 31 + index);
        bin += rand_range(12, 40);
      end
      // 4 r / thr is exactly the limit, and the width is exactly the limit
      fill(bin, width_limit, 25 * conf_limit - ((round % 3 == 2) ? 1 : 0));
      gate_set.bot_conf_min = CONF_W'(conf_limit);
      if (round % 2 == 0) begin
        gate_set.bot_width_min = WIDTH_W'(width_limit);
        gate_set.bot_width_max = WIDTH_W'(63);
      end else begin
        gate_set.bot_width_min = WIDTH_W'(1);
        gate_set.bot_width_max = WIDTH_W'(width_limit);
      end
      run_gate();
    end
  endtask

  // A start sample below zero gives A = 0, so nothing is subtracted
  task automatic test_negative_start();
    load_table(TABLE_FULL, 1);
    for (int round = 0; round < 6; round++) begin
      int start;
      plain_residual(rand_range(0, 100), rand_range(0, 8), 100);
      start = gate_bin[LANE_GREEN];
      if (round % 2 == 1) begin
        gate_has[LANE_GREEN] = 1'b0;
        set_surface(LANE_NIR, start, start + rand_range(0, 31));
        gate_set.lane_offset[LANE_NIR] = gate_set.lane_offset[LANE_GREEN];
      end
      gate_y[start] = rand_range(FILT_LOW, -1);
      for (int bin = start + 30; bin < S; bin += rand_range(20, 60)) begin
        fill(bin, rand_range(1, 3), rand_range(200, 3000));
      end
      run_gate();
    end
  endtask

  // Reset in the beats, in the search after them and just before the result
  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      random_gate();
      case (round % 3)
        0: gate_reset_at = rand_range(0, BEATS - 1);
        1: gate_reset_at = rand_range(BEATS, BEATS + 30);
        default: gate_reset_at = BEATS - 2 + BOTTOM_LATENCY;
      endcase
      run_gate();
      random_gate();
      run_gate();
    end
  endtask

  // Both decay modes, alone and together: phases of both signs and 0 from
  // either start lane, reference bins inside and beyond the gate, and a
  // blanking that reaches the gate end. The table steps between neighbours,
  // so the phase moves the residual in the blanking.
  task automatic test_decay_modes();
    load_table(TABLE_RANDOM, 1);
    for (int round = 0; round < 48; round++) begin
      int  start;
      int  blank;
      int  lane;
      int  level;
      int  amp;
      int  sign;
      real center;
      new_gate();
      gate_set.decay_mode.ref_level = round % 2 == 1;
      gate_set.decay_mode.phase = (round / 2) % 2 == 1;
      level = rand_range(50, 400);
      flat_threshold(level);
      lane = ((round / 4) % 3 == 2) ? LANE_NIR : LANE_GREEN;
      sign = (round / 12) % 3 - 1;
      if (round % 8 >= 6) begin
        // The blanking ends near or beyond the gate's last bin
        start = S - rand_range(3, 40);
        blank = S - 1 - start + rand_range(-2, 3);
      end else if (round % 8 == 2) begin
        // A position below 0 is clamped before the phase is taken
        start = rand_range(0, 1);
        blank = rand_range(1, 60);
        gate_set.lane_offset[LANE_GREEN] = OFFSET_W'(rand_range(-300, -1));
      end else begin
        start = rand_range(2, S - 200);
        blank = rand_range(1, 60);
      end
      // Without a blanking the first candidate bin's fit reads r(s), whose
      // decay is not moved
      if (round % 8 == 3 && sign != 0) blank = 0;
      // A centred pulse keeps both neighbours of its bin, so its phase is 0
      if (sign == 0 && blank < 2 && round % 8 < 6) blank = 2;
      gate_set.bot_blank = BLANK_W'(blank);
      gate_set.shallow_limit = 8'(rand_range(0, 10));
      amp = rand_range(20000, 300000);

      // Surface in the start lane, with the phase's sign set by its sides.
      // The NIR lane shares the green offset, so its start is its own bin.
      if (lane == LANE_NIR) begin
        gate_set.lane_offset[LANE_NIR] = gate_set.lane_offset[LANE_GREEN];
      end
      set_surface(lane, start, start + rand_range(0, 31));
      if (lane == LANE_GREEN) gate_has[LANE_NIR] = 1'b0;
      if (sign == 0) begin
        gate_set.tail_weight = '0;
        center = real'(start);
      end else begin
        // Far enough from the bin in the NIR lane for its fraction limit
        center = real'(start) +
            real'(sign) * real'(rand_range(5, (lane == LANE_NIR) ? 90 : 45)) / 100.0;
      end
      add_lane_pulse(lane, center, amp, 1.5);
      if (lane == LANE_NIR) begin
        add_lane_pulse(LANE_GREEN, center, amp, 1.5);
      end

      // The blanking sits near the table's own decay, so the phase decides
      // which bins are above. Bin s + 1 keeps the pulse, which sets the
      // sign of the phase.
      for (int bin = start + 2; bin < S; bin++) begin
        longint decay;
        decay = decay_at(bin - start, int'(gate_set.decay_step));
        gate_y[bin] = int'(decay_scaled(longint'(gate_y[start]), decay)) +
            rand_range(-level, level);
      end
      if (start + blank <= S - 1) begin
        gate_y[start+blank] = (round % 3 == 0) ? rand_range(-2000, -1) : rand_range(0, amp);
      end
      if (blank == 0) begin
        gate_y[start+1] += gate_y[start];
        gate_y[start+2] += gate_y[start] / 2;
      end else begin
        for (int bin = start + blank + 1; bin < S; bin += rand_range(8, 40)) begin
          fill(bin, rand_range(1, 4), gate_y[bin] + rand_range(level, 40 * level));
        end
      end
      run_gate();
    end
  endtask

  // A negative phase reads the bin after each blanked bin. At the blanking's
  // last bin that is the bin itself, and at the gate's last bin it lies
  // beyond the gate, which a start in the first beat and the longest
  // blanking reach in a gate of up to 1,027 bins. Only the bin under test
  // can be above, just at or just past the threshold, and the shallow limit
  // is set so that the flag shows whether it is.
  function automatic int model_lane(int round);
    return (round % 8 < 4) ? LANE_GREEN : LANE_NIR;
  endfunction

  task automatic test_phase_edges();
    load_table(TABLE_RANDOM, 1);
    for (int round = 0; round < 16; round++) begin
      int     start;
      int     blank;
      int     target;
      int     level;
      int     amp;
      bit     at_end;
      longint phase;
      new_gate();
      gate_set.decay_mode.phase = 1'b1;
      gate_set.decay_mode.ref_level = round % 4 >= 2;
      gate_set.tail_weight = '0;
      gate_set.lane_offset[LANE_GREEN] = '0;
      level = rand_range(50, 400);
      flat_threshold(level);
      at_end = round % 2 == 0 && S - BEAT_SAMPLES < 2 ** BLANK_W - 1;
      if (at_end) begin
        start  = rand_range(1, BEAT_SAMPLES - 1);
        blank  = 2 ** BLANK_W - 1;
        target = S - 1;
        stat_phase_gate_end++;
      end else begin
        start  = rand_range(2, S - 100);
        blank  = rand_range(2, 60);
        target = start + blank;
      end
      gate_set.bot_blank = BLANK_W'(blank);
      amp = rand_range(100000, 1000000);
      gate_y[start] = amp;
      gate_y[start-1] = amp / 2 + rand_range(0, amp / 4);
      gate_y[start+1] = amp / 2 - rand_range(1, amp / 4);
      if (round % 8 < 4) begin
        set_surface(LANE_GREEN, start, start + rand_range(0, 31));
      end else begin
        // An NIR surface far from its bin, whose fraction is held at 128
        set_surface(LANE_NIR, start, start + rand_range(0, 31));
        gate_set.lane_offset[LANE_NIR] = '0;
        add_lane_pulse(LANE_NIR, real'(start) - real'(rand_range(60, 90)) / 100.0, amp, 1.5);
      end
      gate_pos[model_lane(round)] = int'(lane_pos(model_lane(round)));
      phase = clamp_long(longint'(gate_pos[model_lane(round)]) - 256 * longint'(start), -255, 255);
      for (int bin = start + 2; bin < S; bin++) begin
        if (bin - start <= blank) begin
          gate_y[bin] = int'(decay_scaled(longint'(amp), moved_decay(bin - start, phase))) -
              rand_range(1, 4 * level);
        end else begin
          gate_y[bin] = rand_range(-level, level / 2);
        end
      end
      gate_y[target] = int'(decay_scaled(longint'(amp), moved_decay(target - start, phase))) +
          level + ((round % 4 < 2) ? 1 : 0);
      void'(model_gate());
      gate_set.shallow_limit = 8'(model_merged - ((round % 4 < 2) ? 1 : 0));
      run_gate();
    end
  endtask

  // The latest phase: an NIR surface at the start of a full window, a
  // decision in the first bin of its beat and the largest backward shift
  task automatic test_phase_timing();
    load_table(TABLE_RANDOM, 1);
    for (int round = 0; round < 4; round++) begin
      int decision;
      int bin;
      new_gate();
      gate_set.decay_mode.phase = 1'b1;
      gate_set.decay_mode.ref_level = round % 2 == 1;
      gate_set.bot_blank = BLANK_W'(rand_range(4, 40));
      gate_set.shallow_limit = 8'(rand_range(0, 4));
      gate_set.lane_offset[LANE_GREEN] = '0;
      gate_set.lane_offset[LANE_NIR] = OFFSET_W'(-256 * SHIFT_LIMIT - rand_range(128, 400));
      gate_set.decay_mode.lead = LEAD_W'(round);
      flat_threshold(rand_range(50, 400));
      decision = BEAT_SAMPLES * rand_range(20, BEATS - 40);
      bin = decision - WINDOW_SPAN;
      set_surface(LANE_NIR, bin, decision);
      add_lane_pulse(LANE_NIR, real'(bin) + real'(rand_range(-40, 40)) / 100.0, rand_range(
                     20000, 300000), 1.5);
      add_lane_pulse(LANE_GREEN, real'(bin - SHIFT_LIMIT), rand_range(20000, 300000), 1.5);
      for (int index = 0; index < 4; index++) begin
        add_pulse(bin + rand_range(0, 60), rand_range(2000, 40000), 1.5);
      end
      run_gate();
    end
  endtask

  // Residual just under the table past the start, a few bottoms past the
  // blanking, then the gate, with SHALLOW_LIMIT at or just under the merged
  // width
  task automatic fill_past_start(input int surface, input int blank, input int level,
                                 input int round);
    int first_fill;
    first_fill = ((model_start > surface) ? model_start : surface) + 2;
    for (int bin = first_fill; bin < S; bin++) begin
      int offset;
      offset = bin - model_start;
      if (offset <= blank) begin
        gate_y[bin] = int'(decay_scaled(model_amp, moved_decay(offset, model_phase))) +
            rand_range(0, 2 * level);
      end else begin
        gate_y[bin] = int'(decay_scaled(model_ref_amp, decay_at(offset, int'(gate_set.decay_step))
                           )) + rand_range(-level, level / 2);
      end
    end
    for (int bin = model_start + blank + 4; bin < S; bin += rand_range(12, 60)) begin
      fill(bin, rand_range(1, 3), gate_y[bin] + rand_range(2 * level, 30 * level));
    end
    void'(model_gate());
    gate_set.shallow_limit = 8'((model_merged > 0) ? model_merged - round % 2 : 0);
    run_gate();
  endtask

  // Start amplitudes read between s and the bin on the surface's side, with
  // both signs of the phase, phase 0, a start sample below 0 and neighbours
  // beyond the gate at both ends. The blanking and the bins past it sit at
  // the table's decay of the model's amplitudes, so the merged width and the
  // bottom's amplitude follow A.
  task automatic test_lead_amplitude();
    load_table(TABLE_RANDOM, 1);
    for (int round = 0; round < 60; round++) begin
      int  kind;
      int  lane;
      int  surface;
      int  blank;
      int  level;
      int  amp;
      real center;
      new_gate();
      kind = round % 6;
      lane = (kind >= 4) ? LANE_NIR : LANE_GREEN;
      gate_set.decay_mode.phase = 1'b1;
      gate_set.decay_mode.ref_level = (round / 6) % 2 == 1;
      gate_set.decay_mode.lead = LEAD_W'(1 + (round / 12) % LEAD_MAX);
      gate_set.tail_weight = '0;
      gate_set.lane_offset[LANE_GREEN] = '0;
      gate_set.lane_offset[LANE_NIR] = '0;
      level = rand_range(50, 400);
      flat_threshold(level);
      blank = rand_range(2, 20);
      gate_set.bot_blank = BLANK_W'(blank);
      amp = rand_range(20000, 300000);
      case (kind)
        // Surface after its bin, and before it
        0: begin
          surface = rand_range(10, S - 100);
          center  = real'(surface) + real'(rand_range(5, 45)) / 100.0;
        end
        1: begin
          surface = rand_range(10, S - 100);
          center  = real'(surface) - real'(rand_range(5, 45)) / 100.0;
        end
        // Phase 0 from equal neighbours of the surface bin
        2: begin
          surface = rand_range(10, S - 100);
          center  = real'(surface);
        end
        // Green surface within k bins of the gate start, s = 0 and p < 0
        3: begin
          surface = rand_range(0, int'(gate_set.decay_mode.lead));
          center  = real'(surface) - 0.3;
        end
        // NIR start moved past the gate end, s = S - 1 and p > 0
        4: begin
          gate_set.lane_offset[LANE_NIR] = OFFSET_W'(8 * 256);
          surface = S - rand_range(2, 4);
          center = real'(surface) + real'(rand_range(-30, 30)) / 100.0;
        end
        default: begin
          surface = rand_range(10, S - 100);
          center  = real'(surface) + real'(rand_range(-90, 90)) / 100.0;
        end
      endcase
      set_surface(lane, surface, surface + rand_range(0, 31));
      // A green surface rises over more than 6 bins here, so its start keeps
      // the surface's position, as an NIR start does
      add_lane_pulse(LANE_GREEN, center, amp, (lane == LANE_GREEN) ? 6.0 : 1.2);
      if (lane == LANE_NIR) add_lane_pulse(LANE_NIR, center, amp, 1.2);
      if (kind == 2 && surface > 0) gate_y[surface+1] = gate_y[surface-1];
      gate_pos[lane] = int'(lane_pos(lane));
      void'(model_gate());
      if (round % 7 == 3) begin
        gate_y[model_start] = rand_range(-amp / 8, -1);
        gate_pos[lane] = int'(lane_pos(lane));
        void'(model_gate());
      end

      // Bins past the fit and past both neighbours of s
      fill_past_start(surface, blank, level, round);
    end
  endtask

  // Rising edge below the surface bin: y(m) = amplitude, the gap bins m - 1
  // to m - gap above h, bin m - gap - 1 at or below h, and the bins before
  // it on either side of h, so only the nearest crossing is the edge. The
  // crossing bin lies exactly at h (phi 255), a little below it, far below
  // it, or far below with the edge bin just above h (phi 0). A gap of
  // RISE_SPAN leaves every bin searched above h.
  task automatic rise_edge(input int surface, input int amp, input int gap, input int crossing);
    int level;
    level = amp / 4;
    gate_y[surface] = amp;
    for (int distance = 1; distance <= gap && surface - distance >= 0; distance++) begin
      gate_y[surface-distance] = level + 1 + int'(longint'(amp - level - 1)
          * (gap + 1 - distance) / (gap + 1)) - rand_range(0, amp / (8 * (gap + 1)));
      if (gate_y[surface-distance] <= level) gate_y[surface-distance] = level + 1;
    end
    if (surface - gap - 1 >= 0 && gap < RISE_SPAN) begin
      case (crossing)
        0: gate_y[surface-gap-1] = level;
        1: gate_y[surface-gap-1] = level - rand_range(1, amp / 4);
        2: gate_y[surface-gap-1] = level - rand_range(amp, 2 * amp);
        default: begin
          gate_y[surface-gap-1] = level - rand_range(300, amp);
          if (gap > 0) gate_y[surface-gap] = level + 1;
        end
      endcase
    end
    for (int bin = surface - gap - 2; bin >= 0 && bin >= surface - RISE_SPAN - 4; bin--) begin
      gate_y[bin] = ($urandom_range(0, 1) == 0) ? rand_range(-level, level) :
          rand_range(level + 1, amp);
    end
  endtask

  // Green starts from the rising edge: every gap from e = m to the last bin
  // searched, at each lead, with phi at its limit and at 0, s held at the
  // gate's last bin, decisions in the last beat, whose edge search ends
  // after the gate's last event, and the earliest start the line must
  // hold. Beside them the fallbacks (an edge longer than 6 bins, the gate
  // start inside the search, a surface in bin 0) and the starts that keep
  // the old rule (an NIR start, PHASE 0, LEAD 0). The blanking follows the
  // table's decay of the model's amplitude, so the merged width shows A and
  // E.
  task automatic test_rise_start();
    // S - m, gap and lead of starts held at S - 1, and of one that is S - 1
    // without the hold
    int held[6][3] = '{'{1, 0, 1}, '{1, 0, 3}, '{2, 1, 2}, '{2, 0, 1}, '{3, 0, 1}, '{1, 1, 1}};
    load_table(TABLE_RANDOM, 1);
    for (int round = 0; round < 84; round++) begin
      int surface;
      int decision;
      int gap;
      int amp;
      int level;
      int blank;
      int lane;
      new_gate();
      gate_set.decay_mode.phase = 1'b1;
      gate_set.decay_mode.ref_level = $urandom_range(0, 1) == 1;
      gate_set.decay_mode.lead = LEAD_W'(1 + round % LEAD_MAX);
      gate_set.lane_offset[LANE_NIR] = gate_set.lane_offset[LANE_GREEN];
      level = rand_range(50, 400);
      flat_threshold(level);
      blank = rand_range(2, 20);
      gate_set.bot_blank = BLANK_W'(blank);
      amp = rand_range(20000, 3_000_000);
      lane = LANE_GREEN;
      gap = (round / LEAD_MAX) % RISE_SPAN;
      surface = rand_range(RISE_SPAN + 6, S - 100);
      decision = -1;
      if (round >= 48) begin
        case ((round - 48) / 3)
          // Edge longer than the search
          0: gap = RISE_SPAN;
          // The gate start inside the search, with and without a crossing at
          // bin 0, and a surface in bin 0
          1: begin
            surface = rand_range(1, RISE_SPAN - 1);
            gap = surface;
          end
          2: begin
            surface = rand_range(1, RISE_SPAN - 1);
            gap = surface - 1;
            // A green offset that takes the surface position below 0, which
            // the edge phase does not read
            if (round % 3 == 0) begin
              surface = rand_range(1, 2);
              gap = surface - 1;
              gate_set.lane_offset[LANE_GREEN] = OFFSET_W'(-256 * surface - rand_range(1, 300));
            end
          end
          3: begin
            surface = 0;
            gap = 0;
          end
          // s held at S - 1
          4, 5: begin
            surface = S - held[round-60][0];
            gap = held[round-60][1];
            gate_set.decay_mode.lead = LEAD_W'(held[round-60][2]);
            decision = S - 1;
          end
          // Decisions in the last beat, the edge search ending after the
          // gate's last event, and the longest reach from such a decision
          6: begin
            decision = S - 1 - rand_range(0, BEAT_SAMPLES - 1);
            surface = decision - rand_range(0, 20);
            gap = rand_range(0, RISE_SPAN - 1);
          end
          7: begin
            decision = S - BEAT_SAMPLES + (round % BEAT_SAMPLES);
            surface = decision - WINDOW_SPAN;
            gap = RISE_SPAN - 1;
            gate_set.decay_mode.lead = LEAD_W'(LEAD_MAX);
          end
          // The earliest start, taken at the end of the NIR wait from a
          // decision in the first bin of its beat
          8: begin
            decision = BEAT_SAMPLES * rand_range(20, BEATS - 20);
            surface = decision - WINDOW_SPAN;
            gap = RISE_SPAN - 1;
            gate_set.decay_mode.lead = LEAD_W'(LEAD_MAX);
          end
          // An NIR start, PHASE 0 and LEAD 0 keep the old rule
          9: lane = LANE_NIR;
          10: gate_set.decay_mode.phase = 1'b0;
          default: gate_set.decay_mode.lead = '0;
        endcase
      end
      if (decision < 0) decision = surface + rand_range(0, 31);
      rise_edge(surface, amp, gap, (round + round / (LEAD_MAX * RISE_SPAN)) % 4);
      set_surface(LANE_GREEN, surface, decision);
      if (lane == LANE_NIR) begin
        set_surface(LANE_NIR, surface + rand_range(-2, 2), decision + rand_range(-8, 16));
        add_lane_pulse(LANE_NIR, real'(gate_bin[LANE_NIR]) + real'(rand_range(-45, 45)) / 100.0,
                       amp, 1.2);
      end
      gate_pos[LANE_GREEN] = int'(lane_pos(LANE_GREEN));
      if (lane == LANE_NIR) gate_pos[LANE_NIR] = int'(lane_pos(LANE_NIR));
      void'(model_gate());

      // Bins past the surface's neighbour and past both neighbours of s
      fill_past_start(surface, blank, level, round);
    end
  endtask

  // Ratios up to 2 on a start amplitude near full scale. The filler bins
  // lie near the lowest sample, so their residual reaches about -3 x 2^23.
  // The last bottom sits on a small ratio after a large one, so its fit
  // reads such a residual, and the smaller spikes before it rank below it.
  task automatic test_full_scale_decay();
    table_e kinds[3] = '{TABLE_RANDOM, TABLE_STEPS, TABLE_FULL};
    for (int round = 0; round < 18; round++) begin
      int start;
      int blank;
      int step;
      int last;
      if (round % 6 == 0) load_table(kinds[(round/6)%3], 1);
      new_gate();
      step = (round % 2 == 0) ? 0 : rand_range(0, 3);
      gate_set.decay_step = 2'(step);
      gate_set.decay_mode.ref_level = (round / 2) % 2 == 1;
      gate_set.decay_mode.phase = (round / 3) % 2 == 1;
      flat_threshold(rand_range(100, 200000));
      gate_set.bot_conf_min = CONF_W'(rand_range(0, 8));
      gate_set.shallow_limit = 8'(rand_range(0, 20));
      start = rand_range(2, S / 2);
      blank = rand_range(0, 24);
      gate_set.bot_blank = BLANK_W'(blank);

      // Last bottom
      last = S;
      for (int bin = start + blank + 2; bin < S - 1 && bin < start + blank + 400; bin++) begin
        if (decay_at(bin - start, step) < 8000 && decay_at(bin - 1 - start, step) > 40000) begin
          last = bin;
          break;
        end
      end

      for (int bin = 0; bin < S; bin++) begin
        gate_y[bin] = (round % 3 == 0) ? FILT_LOW : rand_range(FILT_LOW, FILT_LOW / 2);
      end
      for (int bin = start + 1; bin < last - 2; bin += rand_range(5, 30)) begin
        gate_y[bin] = rand_range(FILT_HIGH / 2, FILT_HIGH - 2 ** 21);
      end
      if (last < S) gate_y[last] = FILT_HIGH;
      gate_y[start] = (round % 4 == 0) ? FILT_HIGH : FILT_HIGH - rand_range(0, 100000);
      if (start + blank < S && round % 5 != 4) begin
        gate_y[start+blank] = FILT_HIGH - rand_range(0, 1000);
      end
      set_surface(LANE_GREEN, start, start + rand_range(0, 31));
      run_gate();
    end
  endtask

  // --------------------------------------------------------------------------
  // Random gates
  // --------------------------------------------------------------------------

  // Surface, backscatter and bottoms, with random decisions of both lanes
  task automatic random_gate();
    int surface;
    int choice;
    new_gate();
    gate_noise = rand_range(0, 3000);
    gate_set.bot_factor = FACTOR_W'(rand_range(0, 3000));
    gate_set.bot_blank = BLANK_W'(($urandom_range(0, 7) == 0) ? $urandom : rand_range(0, 40));
    gate_set.bot_width_min = WIDTH_W'(rand_range(0, 4));
    gate_set.bot_width_max = WIDTH_W'(($urandom_range(0, 3) == 0) ? rand_range(0, 63) : 63);
    gate_set.bot_conf_min = CONF_W'(rand_range(0, 12));
    gate_set.shallow_limit = 8'(rand_range(0, 80));
    for (int bin = 0; bin < S; bin++) begin
      gate_y[bin] = rand_range(-2000, 2000);
      gate_gain[bin] = 4096 + (bin * rand_range(0, 8));
      if (gate_gain[bin] > 65535) gate_gain[bin] = 65535;
    end
    surface = rand_range(0, S - 1);
    add_pulse(surface, rand_range(10000, 4_000_000), 1.0 + real'($urandom_range(0, 30)) / 10.0);
    add_backscatter(surface, rand_range(0, 200000), int'(gate_set.decay_step));
    for (int index = rand_range(0, 6); index > 0; index--) begin
      add_pulse(rand_range(surface, S - 1), rand_range(-20000, 300000), 1.0 + real'($urandom_range(
                0, 20)) / 10.0);
    end
    gate_set.decay_mode = decay_mode_t'($urandom_range(0, 3));
    gate_set.decay_mode.lead = LEAD_W'($urandom_range(0, LEAD_MAX));
    choice = $urandom_range(0, 5);
    if (choice != 0) begin
      int decision;
      decision = surface + rand_range(0, 31);
      set_surface(LANE_GREEN, surface + rand_range(-2, 2), decision);
      if (choice >= 3) begin
        set_surface(LANE_NIR, surface + rand_range(-4, 4), decision + rand_range(-40, 40));
      end
    end else if ($urandom_range(0, 1) == 1) begin
      set_surface(LANE_NIR, surface, surface + rand_range(0, 31));
    end
    if (gate_has[LANE_NIR]) begin
      add_lane_pulse(LANE_NIR, real'(gate_bin[LANE_NIR]) + real'(rand_range(-60, 60)) / 100.0,
                     rand_range(5000, 2_000_000), 1.0 + real'($urandom_range(0, 20)) / 10.0);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    int random_gates;
    int rise_gap_missing;
    logic [31:0] unused_data;

    errors = 0;
    rise_gap_missing = 0;
    if (!$value$plusargs("gates=%d", random_gates)) random_gates = 60;

    rst_n = 1'b0;
    regs_bottom_settings = '0;
    regs_bottom_table_bank = 1'b0;
    regs_bottom_table_req = '0;
    active_bank = 1'b0;
    new_junk();
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Both banks hold a table before the first gate
    load_table(TABLE_EXP, 80);
    load_table(TABLE_ZERO, 1);
    table_access(1'b0, 0, '0, unused_data);

    test_narrow_runs();
    test_gaps();
    test_overflow();
    test_gate_end();
    test_edge_bins();
    test_blanking();
    test_nir_start();
    test_green_fallback();
    test_early_start();
    test_limits();
    test_decay_modes();
    test_phase_edges();
    test_phase_timing();
    test_full_scale_decay();
    test_lead_amplitude();
    test_rise_start();

    for (int index = 0; index < random_gates; index++) begin
      if (index % 15 == 0) begin
        load_table(table_e'($urandom_range(0, 4)), rand_range(5, 400));
      end
      random_gate();
      run_gate();
    end

    test_limit_edges();
    test_negative_start();
    load_table(TABLE_EXP, 120);
    test_shallow();
    test_merged_width();
    test_no_surface();
    test_reset();

    // No gate may end without the cases the test is for
    $display("tb_bottom: %0d gates, %0d results checked, %0d errors", gates_run, results_checked,
             errors);
    $display("tb_bottom: found %0d, no bottom %0d, no surface %0d, NIR start %0d, green start %0d",
             stat_found, stat_no_bottom, stat_no_start, stat_nir, stat_green);
    $display("tb_bottom: green start at the edge under an NIR surface %0d", stat_start_edge);
    $display("tb_bottom: shallow %0d, over eight candidates %0d, edge %0d, conf 31 %0d, resets %0d",
             stat_shallow, stat_overflow, stat_edge, stat_conf_full, stat_resets);
    $display("tb_bottom: decay steps %0d %0d %0d %0d, fraction + %0d - %0d, water clamp %0d",
             stat_step[0], stat_step[1], stat_step[2], stat_step[3], stat_frac_pos, stat_frac_neg,
             stat_water_clamp);
    $display("tb_bottom: turbid water shallow without its table %0d, clear with it %0d",
             stat_shallow_turbid, stat_clear_turbid);
    $display("tb_bottom: return merged into the surface flagged %0d", stat_shallow_merged);
    $display("tb_bottom: edge at the start %0d, at the end %0d, first and last inner bins %0d %0d",
             stat_edge_start, stat_edge_end, stat_inner_first, stat_inner_last);
    $display("tb_bottom: decay modes 0 %0d, REF %0d, PHASE %0d, both %0d", stat_mode[0],
             stat_mode[1], stat_mode[2], stat_mode[3]);
    $display("tb_bottom: phase + %0d - %0d 0 %0d, result changed by PHASE %0d, by REF %0d",
             stat_phase_pos, stat_phase_neg, stat_phase_zero, stat_phase_changes, stat_ref_changes);
    $display("tb_bottom: reference amplitude 0 %0d, blanking at the gate end %0d, %0d of them %s",
             stat_ref_outside, stat_blank_end, stat_phase_gate_end,
             "reading the bin after the gate");
    $display("tb_bottom: NIR fractions at their limit %0d", stat_nir_limit);
    $display("tb_bottom: decay above A %0d, residual below -2^%0d %0d, fitted against one %0d",
             stat_scaled_over, FILT_W, stat_resid_wide, stat_fit_wide);
    $display("tb_bottom: lead 0 %0d, 1 %0d, 2 %0d, 3 %0d, cut by the NIR hold %0d, %s %0d",
             stat_lead[0], stat_lead[1], stat_lead[2], stat_lead[3], stat_lead_held,
             "green start at bin 0", stat_lead_green_low);
    $display("tb_bottom: lead amplitude toward s + 1 %0d, s - 1 %0d, p = 0 %0d, %s %0d %0d",
             stat_lead_next, stat_lead_previous, stat_lead_flat,
             "neighbour before and after the gate", stat_lead_gate_low, stat_lead_gate_high);
    $display(
        "tb_bottom: lead amplitude moved %0d, above 0 from y(s) < 0 %0d, %0d amplitudes checked",
        stat_lead_moved, stat_lead_negative, amps_checked);
    $display("tb_bottom: rising-edge start at lead 1 %0d, 2 %0d, 3 %0d", stat_rise_lead[1],
             stat_rise_lead[2], stat_rise_lead[3]);
    $display("tb_bottom: rising-edge gap m - e of 0 to 5: %0d %0d %0d %0d %0d %0d",
             stat_rise_gap[0], stat_rise_gap[1], stat_rise_gap[2], stat_rise_gap[3],
             stat_rise_gap[4], stat_rise_gap[5]);
    $display("tb_bottom: rising edge with phi 255 %0d, %s %0d and %0d, s held %0d, %0d of them %s",
             stat_rise_phi_full, "whole bins less one and not", stat_rise_borrow, stat_rise_whole,
             stat_rise_held, stat_rise_held_phi, "below 255");
    $display("tb_bottom: rising edge from a decision in the last beat %0d", stat_rise_last_beat);
    $display("tb_bottom: no rising edge in 6 bins %0d, in the bins to the gate start %0d, %s %0d",
             stat_rise_far, stat_rise_clipped, "surface bin 0", stat_rise_first_bin);
    $display("tb_bottom: old start rule with an NIR start %0d, PHASE 0 %0d, LEAD 0 %0d",
             stat_rise_nir, stat_rise_phase_off, stat_rise_lead_off);
    for (int gap = 0; gap < RISE_SPAN; gap++) begin
      if (stat_rise_gap[gap] == 0) rise_gap_missing++;
    end
    if (stat_found == 0 || stat_no_bottom == 0 || stat_no_start == 0 || stat_nir == 0
        || stat_green == 0 || stat_start_edge == 0 || stat_shallow == 0 || stat_overflow == 0 || stat_edge == 0
        || stat_resets == 0 || stat_step[0] == 0 || stat_step[1] == 0 || stat_step[2] == 0
        || stat_step[3] == 0 || stat_frac_pos == 0 || stat_frac_neg == 0
        || stat_shallow_turbid == 0 || stat_clear_turbid == 0 || stat_shallow_merged == 0
        || stat_edge_start == 0 || stat_edge_end == 0 || stat_inner_first == 0
        || stat_inner_last == 0 || stat_mode[0] == 0 || stat_mode[1] == 0 || stat_mode[2] == 0
        || stat_mode[3] == 0 || stat_phase_pos == 0 || stat_phase_neg == 0 || stat_phase_zero == 0
        || stat_phase_changes == 0 || stat_ref_changes == 0 || stat_ref_outside == 0
        || stat_blank_end == 0 || stat_scaled_over == 0 || stat_resid_wide == 0
        || stat_fit_wide == 0 || stat_lead[0] == 0 || stat_lead[1] == 0 || stat_lead[2] == 0
        || stat_lead[3] == 0 || stat_lead_held == 0 || stat_lead_green_low == 0
        || stat_lead_next == 0 || stat_lead_previous == 0 || stat_lead_flat == 0
        || stat_lead_gate_low == 0 || stat_lead_gate_high == 0 || stat_lead_moved == 0
        || stat_lead_negative == 0 || stat_rise_lead[1] == 0 || stat_rise_lead[2] == 0
        || stat_rise_lead[3] == 0 || rise_gap_missing != 0
        || stat_rise_phi_full == 0 || stat_rise_borrow == 0 || stat_rise_whole == 0
        || stat_rise_held == 0 || stat_rise_last_beat == 0 || stat_rise_far == 0
        || stat_rise_clipped == 0 || stat_rise_first_bin == 0 || stat_rise_nir == 0
        || stat_rise_phase_off == 0 || stat_rise_lead_off == 0
        || (S - BEAT_SAMPLES < 2 ** BLANK_W - 1 && stat_phase_gate_end == 0)) begin
      errors++;
      $error("tb_bottom: a case of the test did not occur");
    end
    if (BOTTOM_LATENCY > LATENCY_LIMIT) begin
      errors++;
      $error("tb_bottom: latency %0d over %0d", BOTTOM_LATENCY, LATENCY_LIMIT);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
