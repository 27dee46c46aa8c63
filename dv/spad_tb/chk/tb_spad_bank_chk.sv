// ============================================================================
// tb_spad_bank_chk.sv : bank ownership between binning and readout
// ============================================================================

`include "tb_macros.svh"

// Checkers observe only the fields of the interface structs they need.
/* verilator lint_off UNUSEDSIGNAL */

module tb_spad_bank_chk
  import slr_spad_pkg::*;
(
  input logic                              clk,
  input logic                              rst_sync_n,
  input spad_bin_event_t [BEAMS-1:0]       frame_hist_event,
  input spad_hist_desc_t                   frame_read_desc,
  input logic                              frame_read_desc_valid,
  input logic                              read_frame_done,
  input logic                              read_frame_init_done,
  input spad_word_cmd_t                    read_hist_rd_cmd,
  input spad_word_cmd_t                    read_hist_clr_cmd,
  input logic                              read_hist_init_clear
);

  // --------------------------------------------------------------------------
  // Bank under readout, from its handover to read_frame_done
  // --------------------------------------------------------------------------
  logic under_readout;
  logic readout_bank;
  logic owned;
  logic owned_bank;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      under_readout <= 1'b0;
      readout_bank  <= 1'b0;
    end else begin
      if (frame_read_desc_valid) begin
        under_readout <= 1'b1;
        readout_bank  <= frame_read_desc.bank;
      end else if (read_frame_done) begin
        under_readout <= 1'b0;
      end
    end
  end

  // The handover cycle and the done cycle both count as owned
  assign owned      = under_readout || frame_read_desc_valid;
  assign owned_bank = frame_read_desc_valid ? frame_read_desc.bank : readout_bank;

  logic [BEAMS-1:0] event_in_owned_bank;
  logic             any_event;

  always_comb begin
    any_event = 1'b0;
    for (int b = 0; b < BEAMS; b++) begin
      event_in_owned_bank[b] = frame_hist_event[b].valid && owned &&
                               frame_hist_event[b].bank == owned_bank;
      any_event = any_event || frame_hist_event[b].valid;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Section 7.4: an event never goes to the bank under readout
  a_event_not_in_readout_bank: assert property (@(posedge clk) disable iff (!rst_sync_n)
    event_in_owned_bank == '0)
  else `TB_ERROR(("frame_hist_event to bank %0d under readout, beams 0x%0h", owned_bank,
                  event_in_owned_bank))

  // Section 4.4: a histogram is handed over only while no bank is under readout
  a_one_bank_in_readout: assert property (@(posedge clk) disable iff (!rst_sync_n)
    frame_read_desc_valid |-> !under_readout)
  else `TB_ERROR(("handover of bank %0d while bank %0d is under readout",
                  frame_read_desc.bank, readout_bank))

  // Section 4.4: only the bank under readout is freed
  a_done_after_handover: assert property (@(posedge clk) disable iff (!rst_sync_n)
    read_frame_done |-> under_readout)
  else `TB_ERROR(("read_frame_done with no bank under readout"))

  // Section 8: readout reads and clears touch the bank under readout only
  a_read_in_owned_bank: assert property (@(posedge clk) disable iff (!rst_sync_n)
    read_hist_rd_cmd.valid |-> owned && read_hist_rd_cmd.bank == owned_bank)
  else `TB_ERROR(("read of bank %0d word %0d outside the bank under readout",
                  read_hist_rd_cmd.bank, read_hist_rd_cmd.word))

  a_clear_in_owned_bank: assert property (@(posedge clk) disable iff (!rst_sync_n)
    read_hist_clr_cmd.valid |-> owned && read_hist_clr_cmd.bank == owned_bank)
  else `TB_ERROR(("clear of bank %0d word %0d outside the bank under readout",
                  read_hist_clr_cmd.bank, read_hist_clr_cmd.word))

  // Section 3: no event is stored and no histogram handed over before the
  // clear after reset has ended
  a_no_event_in_clear: assert property (@(posedge clk) disable iff (!rst_sync_n)
    read_hist_init_clear || !read_frame_init_done |-> !any_event && !frame_read_desc_valid)
  else `TB_ERROR(("stored event or handover while the banks are cleared after reset"))

  // Section 3: the clear after reset runs once, before init_done
  a_init_clear_before_done: assert property (@(posedge clk) disable iff (!rst_sync_n)
    read_frame_init_done |=> read_frame_init_done && !read_hist_init_clear)
  else `TB_ERROR(("read_frame_init_done fell, or a bank clear after it"))

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // Events stored in one bank while the other is read out
  c_event_beside_readout: cover property (@(posedge clk) disable iff (!rst_sync_n)
    any_event && under_readout);

  // A handover in the cycle after the previous readout freed its bank
  c_handover_after_done: cover property (@(posedge clk) disable iff (!rst_sync_n)
    read_frame_done ##1 frame_read_desc_valid);

endmodule
