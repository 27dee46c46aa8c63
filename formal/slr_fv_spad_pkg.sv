// ============================================================================
// slr_fv_spad_pkg.sv : SPAD commit rules for the proofs
// ============================================================================

package slr_fv_spad_pkg;

  import slr_spad_pkg::*;

  localparam int unsigned RULE_W = 12;

  // Guard bins of dead-time mode, wide enough for any DEAD_BINS
  function automatic logic [RULE_W-1:0] rule_guard(input spad_cfg_t cfg);
    logic [RULE_W-1:0] rounded;
    rounded = RULE_W'(cfg.dead_bins) + RULE_W'(WORD_BINS - 1);
    return (cfg.mode == MODE_DEAD) ? {rounded[RULE_W-1:LANE_W], LANE_W'(0)} : '0;
  endfunction

  // Rules of a commit, on the settings as the frame unit receives them
  function automatic logic cfg_legal(input spad_cfg_t cfg);
    return cfg.shots != '0 && cfg.shots <= SHOTS_W'(SHOTS_MAX)
        && cfg.num_bins[2:0] == '0 && cfg.num_bins >= NUM_BINS_W'(BINS_MIN)
        && cfg.num_bins <= NUM_BINS_W'(BINS_MAX)
        && cfg.mode inside {MODE_RAW, MODE_DEAD, MODE_FIRST}
        && (cfg.mode != MODE_DEAD || cfg.dead_bins != '0)
        && RULE_W'(cfg.num_bins) + rule_guard(cfg) <= RULE_W'(BINS_MAX) && cfg.beam_mask != '0;
  endfunction

endpackage
