# Corner and wiring reports

set report_file $::env(REPORTS_DIR)/6_corners.rpt
close [open $report_file w]

proc append_line {file text} {
  set channel [open $file a]
  puts $channel $text
  close $channel
}

# Report the worst setup and hold path of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    append_line $report_file "corner $corner $check"
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -format end >> $report_file
  }
}

# Report the worst path between every two clocks of each corner
set clocks [all_clocks]
append_line $report_file "clocks [llength $clocks]"
foreach corner $::env(CORNERS) {
  foreach launch $clocks {
    foreach capture $clocks {
      if {$launch eq $capture} {
        continue
      }
      append_line $report_file "corner $corner crossing [get_name $launch] [get_name $capture]"
      report_checks -path_delay max -from $launch -to $capture -corner $corner \
        -group_path_count 1 -format end >> $report_file
    }
  }
}

# Count the signal nets that join two pins or more, with and without wire
set block [ord::get_db_block]
set routed 0
set open 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open
  } else {
    incr routed
  }
}
append_line $report_file "nets routed $routed unrouted $open"
puts "corners: wrote $report_file"
