# Equivalence of one mutated module with the unmutated one. The RAM macro
# models are black boxes on both sides, and opt_mem drops write ports whose
# enable is constant zero, such as a loop pass past the end of an array.
# Only ports and registers (names ending in _r) keep their names, so that the
# design splits into tens of partitions between registers, not thousands.
# Partitions without memory go to Yosys sat first, and the rest to sby.

[gold]
read_slang --keep-hierarchy -f @ROOT@/rtl/sim_macros.f -f @GOLD_LIST@ --top @TOP@
blackbox fakeram*
hierarchy -top @TOP@
prep -flatten -top @TOP@
opt_mem
opt_clean -purge
rename -hide w:* x:* %d w:*_r %d

[gate]
read_slang --keep-hierarchy -f @ROOT@/rtl/sim_macros.f -f @GATE_LIST@ --top @TOP@
blackbox fakeram*
hierarchy -top @TOP@
prep -flatten -top @TOP@
opt_mem
opt_clean -purge
rename -hide w:* x:* %d w:*_r %d

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
