# ==============================================================================
# spad_read.sby : proof of the SPAD readout credits
# ==============================================================================

# Readout credits: each item takes a credit exactly when it is a header, the first of a pair of output words or a trailer, and the items holding credits never exceed OUT_QUEUE_DEPTH
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top slr_fv_spad_read -f files.f
memory_map -rom-only
prep -top slr_fv_spad_read

[file files.f]
slr_spad_build_reduced.sv
slr_spad_pkg.sv
slr_fv_spad_pkg.sv
slr_spad_read.sv
slr_fv_reset.sv
slr_fv_spad_read.sv

[files]
../rtl/build/slr_spad_build_reduced.sv
../rtl/slr_spad_pkg.sv
slr_fv_spad_pkg.sv
../rtl/slr_spad_read.sv
slr_fv_reset.sv
slr_fv_spad_read.sv
