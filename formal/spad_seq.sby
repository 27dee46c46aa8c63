# ==============================================================================
# spad_seq.sby : proof of the SPAD shot sequence numbers
# ==============================================================================

# Sequence numbers at the frame unit: 0 after reset, the next 32-bit number for every shot start seen while enabled, wrapping from 2^32 - 1 to 0, and no other change
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top slr_fv_spad_seq -f files.f
memory_map -rom-only
prep -top slr_fv_spad_seq

[file files.f]
slr_spad_build_reduced.sv
slr_spad_pkg.sv
slr_spad_frame_ctrl.sv
slr_spad_frame_bin.sv
slr_spad_frame.sv
slr_fv_reset.sv
slr_fv_spad_seq.sv

[files]
../rtl/build/slr_spad_build_reduced.sv
../rtl/slr_spad_pkg.sv
../rtl/slr_spad_frame_ctrl.sv
../rtl/slr_spad_frame_bin.sv
../rtl/slr_spad_frame.sv
slr_fv_reset.sv
slr_fv_spad_seq.sv
