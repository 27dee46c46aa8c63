# ==============================================================================
# spad_pack.sby : proof of the SPAD output queue bound
# ==============================================================================

# Output queue of the packer: under the credit flow control no beat meets a full queue, the queue holds at most OUT_QUEUE_DEPTH beats, and one credit returns for each beat taken and none for an item not received
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top slr_fv_spad_pack -f files.f
memory_map -rom-only
prep -top slr_fv_spad_pack

[file files.f]
slr_spad_build_reduced.sv
slr_spad_pkg.sv
slr_fifo.sv
slr_spad_pack.sv
slr_fv_reset.sv
slr_fv_spad_pack.sv

[files]
../rtl/build/slr_spad_build_reduced.sv
../rtl/slr_spad_pkg.sv
../rtl/slr_fifo.sv
../rtl/slr_spad_pack.sv
slr_fv_reset.sv
slr_fv_spad_pack.sv
