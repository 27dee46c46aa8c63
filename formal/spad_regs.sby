# ==============================================================================
# spad_regs.sby : proof of the SPAD counters and settings commit
# ==============================================================================

# Counters and commit at the register unit: each counter steps by its events and stops at 2^32 - 1, a clear leaves the events of its cycle, the staged copy takes the whole software copy at a kept commit only, the active copy changes only when a histogram opens, and the settings offered to the frame unit keep the commit rules
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top slr_fv_spad_regs -f files.f
memory_map -rom-only
prep -top slr_fv_spad_regs

[file files.f]
slr_spad_build_reduced.sv
slr_spad_pkg.sv
slr_fv_spad_pkg.sv
slr_spad_regs.sv
slr_fv_reset.sv
slr_fv_spad_regs.sv

[files]
../rtl/build/slr_spad_build_reduced.sv
../rtl/slr_spad_pkg.sv
slr_fv_spad_pkg.sv
../rtl/slr_spad_regs.sv
slr_fv_reset.sv
slr_fv_spad_regs.sv
