# Slack at each corner

# Record the worst setup and hold slack of each corner as metrics of the final
# stage, because the flow's own metrics give only the worst over all corners.
# The flow puts the stage name in front of every metric of the step, so the
# names here start after it.
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  puts [format "finish: corner %s, worst setup slack %.1f ps, worst hold slack %.1f ps" \
    $corner $setup $hold]
  utl::metric_float "timing__setup__ws__corner:$corner" $setup
  utl::metric_float "timing__hold__ws__corner:$corner" $hold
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
