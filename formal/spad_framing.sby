# ==============================================================================
# spad_framing.sby : proof of the SPAD framing error count
# ==============================================================================

# Framing errors at the frame unit: each cycle counts one error for a start that ends an open shot or an end with no shot open, and one for events on enabled beams with no shot open, both while enabled except the first
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top slr_fv_spad_framing -f files.f
memory_map -rom-only
prep -top slr_fv_spad_framing

[file files.f]
slr_spad_build_reduced.sv
slr_spad_pkg.sv
slr_spad_frame_ctrl.sv
slr_spad_frame_bin.sv
slr_spad_frame.sv
slr_fv_reset.sv
slr_fv_spad_framing.sv

[files]
../rtl/build/slr_spad_build_reduced.sv
../rtl/slr_spad_pkg.sv
../rtl/slr_spad_frame_ctrl.sv
../rtl/slr_spad_frame_bin.sv
../rtl/slr_spad_frame.sv
slr_fv_reset.sv
slr_fv_spad_framing.sv
