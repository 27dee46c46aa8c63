# ==============================================================================
# commit.sby : proof of atomic shadow-register updates
# ==============================================================================

# Atomic shadow-register updates: the staged copy changes only at commit step 1 and the active copy only at step 2, each whole, and a shot takes one generation of placement settings
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top slr_fv_commit -f files.f
memory_map -rom-only
prep -top slr_fv_commit

[file files.f]
slr_build_reduced.sv
slr_pkg.sv
slr_capture_pkg.sv
slr_fifo.sv
slr_regs_axil.sv
slr_regs_map.sv
slr_regs_counters.sv
slr_regs_packer.sv
slr_regs.sv
slr_capture_trig.sv
slr_fv_reset.sv
slr_fv_commit.sv

[files]
../rtl/build/slr_build_reduced.sv
../rtl/slr_pkg.sv
../rtl/slr_capture_pkg.sv
../rtl/slr_fifo.sv
../rtl/slr_regs_axil.sv
../rtl/slr_regs_map.sv
../rtl/slr_regs_counters.sv
../rtl/slr_regs_packer.sv
../rtl/slr_regs.sv
../rtl/slr_capture_trig.sv
slr_fv_reset.sv
slr_fv_commit.sv
