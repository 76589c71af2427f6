# Slack at each corner

# Read the extracted parasitics once for each corner. The flow's final report
# reads them without -corner, which leaves many nets of the second corner
# with no wire capacitance and makes its figures optimistic.
set spef_file $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef_file]} {
  error "finish: no parasitics in $spef_file"
}
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $spef_file
}

# Record the worst and total negative setup and hold slack of each corner as
# metrics of the final stage. The flow's own slack metrics come from its
# single read of the parasitics, so the layout report uses these instead. The
# flow puts the stage name in front of every metric of the step, so the names
# here start after it.
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  set setup_total [sta::total_negative_slack -max -corner $corner]
  set hold_total [sta::total_negative_slack -min -corner $corner]
  puts [format "finish: corner %s, worst setup slack %.1f ps (total %.1f ps), worst hold slack %.1f ps (total %.1f ps)" \
    $corner $setup $setup_total $hold $hold_total]
  utl::metric_float "timing__setup__ws__corner:$corner" $setup
  utl::metric_float "timing__hold__ws__corner:$corner" $hold
  utl::metric_float "timing__setup__tns__corner:$corner" $setup_total
  utl::metric_float "timing__hold__tns__corner:$corner" $hold_total
}

# List the start and end of the worst paths of each corner
set path_report $::env(REPORTS_DIR)/6_corner_paths.rpt
set path_file [open $path_report w]
close $path_file
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    report_checks -path_delay $check -corner $corner -group_path_count 10 \
      -endpoint_path_count 1 -format short >> $path_report
  }
}
puts "finish: worst paths of each corner in $path_report"
