# Yosys elaboration checks
yosys -import

set top $::env(GVE_TOP)
set lists {}
foreach list $::env(GVE_FILE_LISTS) {
  lappend lists -f $list
}

# Read the macro models with the design so that their ports are checked
# against the wrapper instances instead of being trusted as black boxes
yosys read_slang {*}$lists --top $top
yosys hierarchy -check -top $top
yosys proc

# Fail on latches, loops, undriven and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*
yosys check -assert -nolatches
yosys stat
