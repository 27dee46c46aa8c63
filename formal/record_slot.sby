# ==============================================================================
# record_slot.sby : proof of one record per gate in its slot
# ==============================================================================

# One record per accepted trigger and latency bound at the register unit: each end-of-gate pulse gives exactly one push or drop, of that shot, 125 cycles later
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top slr_fv_slot -f files.f
memory_map -rom-only
prep -top slr_fv_slot

[file files.f]
slr_build_reduced.sv
slr_pkg.sv
slr_fifo.sv
slr_regs_axil.sv
slr_regs_map.sv
slr_regs_counters.sv
slr_regs_packer.sv
slr_regs.sv
slr_fv_reset.sv
slr_fv_slot.sv

[files]
../rtl/build/slr_build_reduced.sv
../rtl/slr_pkg.sv
../rtl/slr_fifo.sv
../rtl/slr_regs_axil.sv
../rtl/slr_regs_map.sv
../rtl/slr_regs_counters.sv
../rtl/slr_regs_packer.sv
../rtl/slr_regs.sv
slr_fv_reset.sv
slr_fv_slot.sv
