# ==============================================================================
# spad_hist.sby : proof of SPAD event counts in the histogram unit
# ==============================================================================

# Event counts of the histogram unit: every event stored in a bin since the clear of its word is counted, events on one word or bin in consecutive cycles included, and the count stops at 65,535
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top slr_fv_spad_hist -f files.f
memory_map -rom-only
prep -top slr_fv_spad_hist

[file files.f]
slr_spad_build_reduced.sv
slr_spad_pkg.sv
slr_ram_1r1w.sv
slr_spad_hist.sv
slr_fv_reset.sv
slr_fv_spad_hist.sv

[files]
../rtl/build/slr_spad_build_reduced.sv
../rtl/slr_spad_pkg.sv
../rtl/slr_ram_1r1w.sv
../rtl/slr_spad_hist.sv
slr_fv_reset.sv
slr_fv_spad_hist.sv
