# ============================================================================
# M19.eqy : surface fit unit against its M19 copy
# ============================================================================
# gold.f lists the build's sources and gate.f the same with the unit's file
# replaced by the mutated copy. The divider is boxed on both sides because
# its source is the same file in both lists.

[gold]
read_slang --top slr_surf_fit --blackboxed-module slr_div -f gold.f
prep -top slr_surf_fit
memory_map

[gate]
read_slang --top slr_surf_fit --blackboxed-module slr_div -f gate.f
prep -top slr_surf_fit
memory_map

[strategy sat]
use sat
depth 5
