# ==============================================================================
# spad_bank.sby : proof of SPAD bank ownership
# ==============================================================================

# Bank ownership at the frame and histogram units: no handover while a bank is under readout, each histogram handed over once, and no event read or written in a bank from its handover to its release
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
