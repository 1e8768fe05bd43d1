# setup, hold and power at each corner of the routed block, read by the layout summary
# the flow sources this file inside a procedure, so its names are global on purpose
set ::corner_report $::env(REPORTS_DIR)/6_corners.rpt
set report_file [open $::corner_report w]
close $report_file

proc corner_section { title } {
  set report_file [open $::corner_report a]
  puts $report_file "== $title"
  close $report_file
}

foreach corner $::env(CORNERS) {
  corner_section "setup $corner"
  report_checks -path_delay max -corner $corner -group_path_count 10 -format end \
    >> $::corner_report
  corner_section "hold $corner"
  report_checks -path_delay min -corner $corner -group_path_count 10 -format end \
    >> $::corner_report
  corner_section "setup path $corner"
  report_checks -path_delay max -corner $corner >> $::corner_report
  corner_section "hold path $corner"
  report_checks -path_delay min -corner $corner >> $::corner_report
  corner_section "power $corner"
  report_power -corner $corner >> $::corner_report
}

corner_section "area"
report_design_area >> $::corner_report
corner_section "end"
