# ============================================================================
# S27.eqy : SPAD register unit against its S27 copy
# ============================================================================
# gold.f lists the build's sources and gate.f the same with the register
# unit's file replaced by the mutated copy. The read decode is one partition,
# because synthesis merges the counter and beam indices of the original, which
# are the same low address bits, and a split leaves one of them unconstrained.

[gold]
read_slang --top slr_spad_regs -f gold.f
prep -top slr_spad_regs
memory_map

[gate]
read_slang --top slr_spad_regs -f gate.f
prep -top slr_spad_regs
memory_map

[collect *]
group read_*

[strategy sat]
use sat
depth 5
