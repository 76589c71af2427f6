# Setup timing of a synthesized netlist at the slow corner

set top $::env(SYN_TOP)
set path_count $::env(SYN_PATHS)

# Read the libraries and the netlist
# Some ASAP7 cells carry timing groups on output pins, which the reader skips.
suppress_msg 1212
foreach lib $::env(SYN_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $top
read_sdc $::env(SYN_SDC)

# Cut the reset, which is one unbuffered net until placement
set_false_path -from [get_ports i_rst_n]

# Sum the violations before the path search, which frees earlier results
set total_negative [sta::total_negative_slack_cmd max]
set failing [sta::endpoint_violation_count max]

# Find the worst endpoints
set paths [find_timing_paths -path_delay max -group_path_count $path_count \
    -endpoint_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  puts "synth timing: $top has no constrained path"
  exit 1
}

# Report the worst slack and the worst endpoints
puts "synth timing: $top"
puts [format "  worst setup slack  %.1f ps" [get_property [lindex $paths 0] slack]]
puts [format "  total negative     %.1f ps" $total_negative]
puts [format "  failing endpoints  %d" $failing]
puts "  worst paths (slack ps, cells, start, end):"
foreach path $paths {
  set depth [expr {[llength [get_property $path points]] / 2}]
  puts [format "    %8.1f  %3d  %s  ->  %s" [get_property $path slack] $depth \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# Detail the worst path
report_checks -path_delay max -format full -digits 1
