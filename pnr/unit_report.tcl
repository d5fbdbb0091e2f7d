# figures that scripts/pnr_check.py reads after the final report
set reports $::env(REPORTS_DIR)

set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
set handle [open $reports/6_unit_route.rpt w]
puts $handle "routed_nets $routed"
puts $handle "unrouted_nets $unrouted"
close $handle

proc append_line {file line} {
  set handle [open $file a]
  puts $handle $line
  close $handle
}

# worst endpoint of each path group, then every failing one
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set file $reports/6_unit_${corner}_${check}.rpt
    report_checks -path_delay $delay -scenes $corner -format end -no_line_splits -group_path_count 1 > $file
    append_line $file "failing endpoints"
    report_checks -path_delay $delay -scenes $corner -format end -no_line_splits -group_path_count 100000 \
      -endpoint_path_count 1 -slack_max 0 >> $file
  }
}

# Recovery and removal also fall in the tables above, in a path group of
# their own. They are written apart as well, so that a reset left untimed
# shows as a missing figure.
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set file $reports/6_unit_${corner}_${check}.rpt
    close [open $file w]
    if {[llength $async_pins] == 0} {
      continue
    }
    report_checks -path_delay $delay -scenes $corner -to $async_pins -format end -no_line_splits \
      -group_path_count 1 > $file
    append_line $file "failing endpoints"
    report_checks -path_delay $delay -scenes $corner -to $async_pins -format end -no_line_splits \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 0 >> $file
  }
}
