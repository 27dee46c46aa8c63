# ==============================================================================
# accum.sby : proof of no accumulator wrap
# ==============================================================================

# No accumulator wrap: no 20-bit accumulator sum leaves its range, with sequences of up to MAX_SHOTS shots
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top slr_fv_accum -f files.f
memory_map -rom-only
prep -top slr_fv_accum

[file files.f]
slr_build_reduced.sv
slr_pkg.sv
slr_accum_pkg.sv
slr_ram_sp.sv
slr_div.sv
slr_accum.sv
slr_fv_reset.sv
slr_fv_accum.sv

[files]
../rtl/build/slr_build_reduced.sv
../rtl/slr_pkg.sv
../rtl/slr_accum_pkg.sv
../rtl/slr_ram_sp.sv
../rtl/slr_div.sv
../rtl/slr_accum.sv
slr_fv_reset.sv
slr_fv_accum.sv
