# ==============================================================================
# capture.sby : capture unit proofs of order, latency and limits
# ==============================================================================

# One record per accepted trigger, latency bound and tracked gate limits at the capture unit: each accepted trigger leaves the shot queue once and in order, the end-of-gate pulse follows the last gate bus cycle by 2 cycles, gates keep GATE_SPACING, the bound delay lies within DELAY_MIN..DELAY_MAX
[tasks]
g00
g45
g60
g63
g66
g69
g72

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
g00: read_slang -G FIRST=0 -G COUNT=45 --top slr_fv_capture -f files.f
g45: read_slang -G FIRST=45 -G COUNT=15 --top slr_fv_capture -f files.f
g60: read_slang -G FIRST=60 -G COUNT=3 --top slr_fv_capture -f files.f
g63: read_slang -G FIRST=63 -G COUNT=3 --top slr_fv_capture -f files.f
g66: read_slang -G FIRST=66 -G COUNT=3 --top slr_fv_capture -f files.f
g69: read_slang -G FIRST=69 -G COUNT=3 --top slr_fv_capture -f files.f
g72: read_slang -G FIRST=72 -G COUNT=3 --top slr_fv_capture -f files.f
memory_map -rom-only
prep -top slr_fv_capture

[file files.f]
slr_build_reduced.sv
slr_pkg.sv
slr_capture_pkg.sv
slr_div.sv
slr_capture_trig.sv
slr_capture_queue.sv
slr_capture_t0.sv
slr_capture_place.sv
slr_capture_stream.sv
slr_capture.sv
slr_fv_reset.sv
slr_fv_capture.sv

[files]
../rtl/build/slr_build_reduced.sv
../rtl/slr_pkg.sv
../rtl/slr_capture_pkg.sv
../rtl/slr_div.sv
../rtl/slr_capture_trig.sv
../rtl/slr_capture_queue.sv
../rtl/slr_capture_t0.sv
../rtl/slr_capture_place.sv
../rtl/slr_capture_stream.sv
../rtl/slr_capture.sv
slr_fv_reset.sv
slr_fv_capture.sv
