// ============================================================================
// slr_spad_frame.sv : SPAD shot framing, binning and bank control
// ============================================================================

module slr_spad_frame
  import slr_spad_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       tdc_shot_start,
    input  logic                                       tdc_shot_end,
    input  logic               [BEAMS-1:0]             tdc_event_valid,
    input  logic               [BEAMS-1:0][CODE_W-1:0] tdc_event_code,
    input  logic               [TOD_W-1:0]             tod_time,
    input  logic                                       regs_frame_enable,
    input  spad_cfg_t                                  regs_frame_cfg,
    output logic                                       frame_regs_cfg_take,
    output spad_frame_status_t                         frame_regs_status,
    output spad_frame_counts_t                         frame_regs_counts,
    output spad_bin_event_t    [BEAMS-1:0]             frame_hist_event,
    output spad_hist_desc_t                            frame_read_desc,
    output logic                                       frame_read_desc_valid,
    input  logic                                       read_frame_done,
    input  logic                                       read_frame_init_done
);

  localparam int unsigned BANKS = 2;

  function automatic logic [BEAM_COUNT_W-1:0] count_beams(input logic [BEAMS-1:0] beams);
    logic [BEAM_COUNT_W-1:0] total;
    total = '0;
    for (int beam = 0; beam < BEAMS; beam++) begin
      total = total + BEAM_COUNT_W'(beams[beam]);
    end
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // Input registers
  // --------------------------------------------------------------------------

  // ENABLE and the settings are registered with the bus, so a shot start
  // sees the values in use in its own port cycle
  logic                              start_s1;
  logic                              end_s1;
  logic      [BEAMS-1:0]             valid_s1;
  logic      [BEAMS-1:0][CODE_W-1:0] code_s1;
  logic      [TOD_W-1:0]             tod_s1;
  logic                              enable_s1;
  logic                              enable_s2;
  spad_cfg_t                         cfg_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s1  <= 1'b0;
      end_s1    <= 1'b0;
      valid_s1  <= '0;
      enable_s1 <= 1'b0;
      enable_s2 <= 1'b0;
    end else begin
      start_s1  <= tdc_shot_start;
      end_s1    <= tdc_shot_end;
      valid_s1  <= tdc_event_valid;
      enable_s1 <= regs_frame_enable;
      enable_s2 <= enable_s1;
    end
  end

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_code
    always_ff @(posedge clk) begin
      if (tdc_event_valid[beam]) begin
        code_s1[beam] <= tdc_event_code[beam];
      end
    end
  end

  always_ff @(posedge clk) begin
    tod_s1 <= tod_time;
    cfg_s1 <= regs_frame_cfg;
  end

  // --------------------------------------------------------------------------
  // Shot and bank control
  // --------------------------------------------------------------------------

  logic                                            ctrl_frame_shot_s1;
  logic                                            ctrl_frame_drop_s1;
  logic                                            ctrl_frame_idle_s1;
  logic                                            ctrl_frame_bank_s1;
  logic      [BEAMS-1:0]                           ctrl_frame_mask_active;
  logic      [BANKS-1:0]                           ctrl_bin_clear_s1;
  logic                                            ctrl_frame_count_shot_s1;
  logic                                            ctrl_frame_count_drop_s1;
  logic                                            ctrl_frame_pulse_error_s1;
  spad_cfg_t [BANKS-1:0]                           ctrl_frame_bank_cfg;
  // The bank states are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [BANKS-1:0]                           ctrl_frame_bank_accum;
  logic      [BANKS-1:0]                           ctrl_frame_bank_closed;
  logic      [BANKS-1:0]                           ctrl_frame_bank_readout;
  logic      [BANKS-1:0]                           ctrl_frame_bank_drained;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [BANKS-1:0][BEAMS-1:0][PREGATE_W-1:0] bin_ctrl_pregate;

  slr_spad_frame_ctrl u_ctrl (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .frame_ctrl_start_s1      (start_s1),
      .frame_ctrl_end_s1        (end_s1),
      .frame_ctrl_enable_s1     (enable_s1),
      .frame_ctrl_enable_s2     (enable_s2),
      .frame_ctrl_tod_s1        (tod_s1),
      .frame_ctrl_cfg_s1        (cfg_s1),
      .bin_ctrl_pregate         (bin_ctrl_pregate),
      .read_frame_done          (read_frame_done),
      .read_frame_init_done     (read_frame_init_done),
      .ctrl_frame_shot_s1       (ctrl_frame_shot_s1),
      .ctrl_frame_drop_s1       (ctrl_frame_drop_s1),
      .ctrl_frame_idle_s1       (ctrl_frame_idle_s1),
      .ctrl_frame_bank_s1       (ctrl_frame_bank_s1),
      .ctrl_frame_mask_active   (ctrl_frame_mask_active),
      .ctrl_bin_clear_s1        (ctrl_bin_clear_s1),
      .ctrl_frame_count_shot_s1 (ctrl_frame_count_shot_s1),
      .ctrl_frame_count_drop_s1 (ctrl_frame_count_drop_s1),
      .ctrl_frame_pulse_error_s1(ctrl_frame_pulse_error_s1),
      .ctrl_frame_bank_cfg      (ctrl_frame_bank_cfg),
      .ctrl_frame_bank_accum    (ctrl_frame_bank_accum),
      .ctrl_frame_bank_closed   (ctrl_frame_bank_closed),
      .ctrl_frame_bank_readout  (ctrl_frame_bank_readout),
      .ctrl_frame_bank_drained  (ctrl_frame_bank_drained),
      .frame_regs_cfg_take      (frame_regs_cfg_take),
      .frame_regs_status        (frame_regs_status),
      .frame_read_desc          (frame_read_desc),
      .frame_read_desc_valid    (frame_read_desc_valid)
  );

  // --------------------------------------------------------------------------
  // Event classes
  // --------------------------------------------------------------------------

  // Events of accepted shots are masked with their histogram's settings in
  // the next stage, where those settings are at hand
  logic [BEAMS-1:0] events_seen_s1;
  logic [BEAMS-1:0] events_binned_s1;
  logic             stray_error_s1;

  assign events_seen_s1   = valid_s1 & ctrl_frame_mask_active;
  assign events_binned_s1 = ctrl_frame_shot_s1 ? valid_s1 : '0;
  assign stray_error_s1   = ctrl_frame_idle_s1 && (|events_seen_s1);

  // --------------------------------------------------------------------------
  // Binning stages
  // --------------------------------------------------------------------------

  logic [BEAMS-1:0]             valid_s2;
  logic [BEAMS-1:0][CODE_W-1:0] code_s2;
  logic                         bank_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= '0;
    end else begin
      valid_s2 <= events_binned_s1;
    end
  end

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_code_s2
    always_ff @(posedge clk) begin
      if (events_binned_s1[beam]) begin
        code_s2[beam] <= code_s1[beam];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_frame_shot_s1) begin
      bank_s2 <= ctrl_frame_bank_s1;
    end
  end

  // Settings of the histogram of this stage's shot
  spad_cfg_t                  cfg_s2;
  logic      [     BEAMS-1:0] enabled_s2;
  logic                       any_valid_s2;
  logic      [NUM_BINS_W-1:0] guard_s3;
  logic      [NUM_BINS_W-1:0] num_bins_s3;

  assign cfg_s2       = ctrl_frame_bank_cfg[bank_s2];
  assign enabled_s2   = valid_s2 & cfg_s2.beam_mask;
  assign any_valid_s2 = |enabled_s2;

  always_ff @(posedge clk) begin
    if (any_valid_s2) begin
      guard_s3    <= guard_bins(cfg_s2);
      num_bins_s3 <= cfg_s2.num_bins;
    end
  end

  logic [BEAMS-1:0]                           in_gate_s4;
  logic [BEAMS-1:0]                           out_gate_s4;
  logic [BEAMS-1:0][BANKS-1:0][PREGATE_W-1:0] bin_pregate_beam;

  for (genvar beam = 0; beam < BEAMS; beam++) begin : g_bin
    slr_spad_frame_bin u_bin (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .frame_bin_valid_s2     (enabled_s2[beam]),
        .frame_bin_code_s2      (code_s2[beam]),
        .frame_bin_gate_start_s2(cfg_s2.gate_start[beam]),
        .frame_bin_shift_s2     (cfg_s2.bin_shift),
        .frame_bin_bank_s2      (bank_s2),
        .frame_bin_guard_s3     (guard_s3),
        .frame_bin_num_bins_s3  (num_bins_s3),
        .ctrl_bin_clear_s1      (ctrl_bin_clear_s1),
        .bin_hist_event_s4      (frame_hist_event[beam]),
        .bin_frame_in_gate_s4   (in_gate_s4[beam]),
        .bin_frame_out_gate_s4  (out_gate_s4[beam]),
        .bin_ctrl_pregate       (bin_pregate_beam[beam])
    );

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_pregate
      assign bin_ctrl_pregate[bank][beam] = bin_pregate_beam[beam][bank];
    end
  end

  // --------------------------------------------------------------------------
  // Counts
  // --------------------------------------------------------------------------

  spad_frame_counts_t counts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_q <= '0;
    end else begin
      counts_q.shot            <= ctrl_frame_count_shot_s1;
      counts_q.dropped_shot    <= ctrl_frame_count_drop_s1;
      counts_q.framing_errors  <= 2'(ctrl_frame_pulse_error_s1) + 2'(stray_error_s1);
      counts_q.events_in_gate  <= count_beams(in_gate_s4);
      counts_q.events_out_gate <= count_beams(out_gate_s4);
      counts_q.events_no_shot  <= ctrl_frame_idle_s1 ? count_beams(events_seen_s1) : '0;
      counts_q.events_dropped  <= ctrl_frame_drop_s1 ? count_beams(events_seen_s1) : '0;
    end
  end

  assign frame_regs_counts = counts_q;

endmodule
