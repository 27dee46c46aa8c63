# ==============================================================================
# spad_bank.sby : proof of SPAD bank handover and ownership
# ==============================================================================

# Bank handover and ownership at the frame and histogram units: a closed histogram handed over in the first cycle in which it has drained and no bank is under readout, in the order of closing, once, with its first shot number and true shot count; no event read or written in a bank from its handover to its release or during the clear after reset
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top slr_fv_spad_bank -f files.f
memory_map -rom-only
prep -top slr_fv_spad_bank

[file files.f]
slr_spad_build_reduced.sv
slr_spad_pkg.sv
slr_fv_spad_pkg.sv
slr_ram_1r1w.sv
slr_spad_frame_ctrl.sv
slr_spad_frame_bin.sv
slr_spad_frame.sv
slr_spad_hist.sv
slr_fv_reset.sv
slr_fv_spad_bank.sv

[files]
../rtl/build/slr_spad_build_reduced.sv
../rtl/slr_spad_pkg.sv
slr_fv_spad_pkg.sv
../rtl/slr_ram_1r1w.sv
../rtl/slr_spad_frame_ctrl.sv
../rtl/slr_spad_frame_bin.sv
../rtl/slr_spad_frame.sv
../rtl/slr_spad_hist.sv
slr_fv_reset.sv
slr_fv_spad_bank.sv
