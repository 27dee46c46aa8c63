# ==============================================================================
# spad_pileup.sby : proof of the SPAD correction item path
# ==============================================================================

# Item path of the correction: every header, output word and trailer leaves 16 cycles after it entered, in order with its kind, beam and last flag, and guard words leave nothing
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top slr_fv_spad_pileup -f files.f
memory_map -rom-only
prep -top slr_fv_spad_pileup

[file files.f]
slr_spad_build_reduced.sv
slr_spad_pkg.sv
slr_spad_log_table.sv
slr_spad_pileup_sums.sv
slr_spad_pileup_log.sv
slr_spad_pileup_product.sv
slr_spad_pileup.sv
slr_fv_reset.sv
slr_fv_spad_pileup.sv

[files]
../rtl/build/slr_spad_build_reduced.sv
../rtl/slr_spad_pkg.sv
../rtl/slr_spad_log_table.sv
../rtl/slr_spad_pileup_sums.sv
../rtl/slr_spad_pileup_log.sv
../rtl/slr_spad_pileup_product.sv
../rtl/slr_spad_pileup.sv
slr_fv_reset.sv
slr_fv_spad_pileup.sv
