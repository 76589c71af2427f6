# Equivalence of one mutated module with the unmutated one. The RAM macro
# models are black boxes on both sides, and opt_mem drops write ports whose
# enable is constant zero, such as a loop pass past the end of an array.
# Small memories become registers, and only ports and register outputs keep
# their names, so that the design splits into about a hundred partitions
# between registers, not thousands. Every partition goes to sby, because
# Yosys sat stopped with an error on the 1024-bit words of gve_xfm_tpose.

[gold]
read_slang --keep-hierarchy -f @ROOT@/rtl/sim_macros.f -f @GOLD_LIST@ --top @TOP@
blackbox fakeram*
hierarchy -top @TOP@
prep -flatten -top @TOP@
opt_mem
memory_map
opt_clean -purge
rename -hide w:* x:* %d t:*dff* %co:+[Q] w:* %i %d

[gate]
read_slang --keep-hierarchy -f @ROOT@/rtl/sim_macros.f -f @GATE_LIST@ --top @TOP@
blackbox fakeram*
hierarchy -top @TOP@
prep -flatten -top @TOP@
opt_mem
memory_map
opt_clean -purge
rename -hide w:* x:* %d t:*dff* %co:+[Q] w:* %i %d

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
