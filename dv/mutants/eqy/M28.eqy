# ============================================================================
# M28.eqy : range Snell stage against its M28 copy
# ============================================================================
# gold.f lists the build's sources and gate.f the same with the unit's file
# replaced by the mutated copy. The divider and the square root are boxed on
# both sides because their sources are the same files in both lists.

[gold]
read_slang --top slr_range_snell --blackboxed-module slr_div --blackboxed-module slr_sqrt -f gold.f
prep -top slr_range_snell
memory_map

[gate]
read_slang --top slr_range_snell --blackboxed-module slr_div --blackboxed-module slr_sqrt -f gate.f
prep -top slr_range_snell
memory_map

[strategy sat]
use sat
depth 5
