# Synthesis script for gatesyn

set options [dict create top "" filelist "" sdc "" out "" threads 1 paths 20 \
  mem_max_bits 4096 free_period 0 netlist 1 stages ""]
set repeated [dict create lib {} lef {} param {} dont_use {} define {}]

# Read the words, of which lib, lef, param, dont_use and define may repeat
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth: expected key=value, got '$word'"
  }
  set key [string range $word 0 [expr {$split - 1}]]
  set value [string range $word [expr {$split + 1}] end]
  if {[dict exists $repeated $key]} {
    dict lappend repeated $key $value
  } elseif {[dict exists $options $key]} {
    dict set options $key $value
  } else {
    error "synth: unknown key '$key'"
  }
}
foreach key {top filelist sdc out} {
  if {[dict get $options $key] eq ""} {
    error "synth: $key= is missing"
  }
}
if {[llength [dict get $repeated lib]] == 0} {
  error "synth: no lib= given"
}
set top [dict get $options top]
set out [dict get $options out]
file mkdir $out

# Expand a file list as the simulators read it
proc read_file_list {path sources_name includes_name defines_name} {
  upvar $sources_name sources
  upvar $includes_name includes
  upvar $defines_name defines
  if {![file readable $path]} {
    error "synth: cannot read file list $path"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set nested 0
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    foreach word $line {
      if {$nested} {
        read_file_list $word sources includes defines
        set nested 0
      } elseif {$word eq "-f" || $word eq "-F"} {
        set nested 1
      } elseif {[string match +incdir+* $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} {
            lappend includes $dir
          }
        }
      } elseif {[string match +define+* $word]} {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} {
            lappend defines $define
          }
        }
      } else {
        lappend sources $word
      }
    }
  }
}

set sources {}
set includes {}
set defines [dict get $repeated define]
read_file_list [dict get $options filelist] sources includes defines
puts "synth: $top, [llength $sources] files from [dict get $options filelist]"

# Load the libraries
set_thread_count [dict get $options threads]
foreach lib [dict get $repeated lib] {
  read_liberty $lib
}
foreach lef [dict get $repeated lef] {
  read_lef $lef
}
foreach pattern [dict get $repeated dont_use] {
  set_dont_use -quiet $pattern
}

# Set the build rules
# Registers keep their polarity so that the equivalence check pairs them, and
# reset gates go only where a netlist started from X would keep an unknown.
set_memory_limit [dict get $options mem_max_bits]
set_design_rules -same_polarity
set_reset_gates -where_needed
if {[dict get $options free_period]} {
  set_free_period
}

# Keep both copies of every lockstep pair as cells of their own, with the
# ports of the text, so that synthesis neither merges them nor shares logic
# across their borders. Each copy is built where it stands, because one
# build for all places missed the clock on the engine's result output.
set lockstep_units [dict create nmb_top {nmb_march nmb_sched} nmb_group {nmb_march}]
if {[dict exists $lockstep_units $top]} {
  set_keep_hierarchy -in_place {*}[dict get $lockstep_units $top]
}

# Read the design and constraints
set rtl_words [list -top $top -ignore_assertions]
foreach dir $includes {
  lappend rtl_words -include $dir
}
foreach define $defines {
  lappend rtl_words -define $define
}
foreach param [dict get $repeated param] {
  lappend rtl_words -parameter $param
}
read_rtl {*}$rtl_words $sources

set before_placement 1
read_sdc [dict get $options sdc]

# Build the netlist
puts "synth: synthesizing $top"
if {[dict get $options stages] ne ""} {
  synthesize -stages [dict get $options stages]
} else {
  synthesize
}

# Write the reports
puts "synth: writing reports to $out"
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count [dict get $options paths] > $out/paths.txt
report_checks -path_count 5000 -format end > $out/endpoints.txt
if {[dict get $options netlist]} {
  write_netlist $out/$top.v
}

# Report the reset tree, from the reset ports, into every flop of its stages,
# whose names end in _reset or _por, and from them
set tree_cells [get_cells -quiet -hierarchical {*_reset.held* *_por.held*}]
if {[llength $tree_cells] > 0} {
  set channel [open $out/resets.txt w]
  puts $channel "reset tree flops [llength $tree_cells]"
  close $channel
  set reset_ports [get_ports -quiet {rst_n por_n}]
  if {[llength $reset_ports] > 0} {
    report_checks -from $reset_ports -path_count 10 -format end >> $out/resets.txt
  }
  report_checks -to $tree_cells -path_count [llength $tree_cells] -format end >> $out/resets.txt
  report_checks -from $tree_cells -path_count 5000 -format end >> $out/resets.txt
  report_checks -from $tree_cells -path_count 3 >> $out/resets.txt
}

# Summarize the layout estimate
set channel [open $out/estimate.txt r]
set estimate [read $channel]
close $channel
set period ""
regexp {period ([0-9.]+)} $estimate -> period
set worst ""
foreach {match slack} [regexp -all -inline {slack (-?[0-9.]+)} $estimate] {
  if {$worst eq "" || $slack < $worst} {
    set worst $slack
  }
}

set channel [open $out/results.txt r]
set results [read $channel]
close $channel
set cells ""
set registers ""
set area ""
regexp {cells ([0-9]+)} $results -> cells
regexp {registers ([0-9]+)} $results -> registers
regexp {area ([0-9.]+)} $results -> area

# Time the paths between every two clocks, which the constraints bound. A
# pair of clocks without a timed path fails the run, because a crossing whose
# bound was lost looks the same.
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
set crossing none
set crossing_missing {}
if {[llength $clock_names] > 1} {
  close [open $out/crossing.txt w]
  foreach launch $clock_names {
    foreach capture $clock_names {
      if {$launch eq $capture} {
        continue
      }
      set before [file size $out/crossing.txt]
      report_checks -from [get_clocks $launch] -to [get_clocks $capture] -path_count 1 \
        >> $out/crossing.txt
      set channel [open $out/crossing.txt r]
      seek $channel $before
      set text [read $channel]
      close $channel
      if {![regexp {Endpoint \S+, slack (-?[0-9.]+)} $text -> slack]} {
        lappend crossing_missing "$launch to $capture"
      } elseif {$crossing eq "none" || $slack < $crossing} {
        set crossing $slack
      }
    }
  }
  if {$crossing ne "none"} {
    set crossing [format %.1f $crossing]
  }
}

set ideal [worst_slack -max]
if {$ideal >= 1e29} {
  set ideal none
} else {
  set ideal [format %.1f $ideal]
}
if {$worst eq ""} {
  set worst none
}
set period_kind period
if {[dict get $options free_period]} {
  set period_kind aim_period
}
set summary "top $top cells $cells registers $registers area $area $period_kind $period"
append summary " estimate_slack $worst ideal_slack $ideal crossing_slack $crossing"
set channel [open $out/summary.txt w]
puts $channel $summary
close $channel
puts "synth: $summary"

# Find the worst endpoint of every unit, named by its instance path
proc unit_of {pin} {
  # Drop the pin, and read a kept module's border (u_sched/u_repair) as a level
  regsub {/[^/]*$} $pin {} cell
  set cell [string map {/ .} $cell]
  regsub -all {\[[0-9]+\]} $cell {} cell
  set instances {}
  foreach part [lrange [split $cell .] 0 end-1] {
    if {[string match u_* $part]} {
      lappend instances $part
    }
  }
  if {[llength $instances] == 0} {
    return top
  }
  return [join $instances .]
}

set channel [open $out/endpoints.txt r]
set endpoints [read $channel]
close $channel
set unit_worst [dict create]
foreach line [split $endpoints "\n"] {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> pin slack]} {
    continue
  }
  set unit [unit_of $pin]
  if {![dict exists $unit_worst $unit] || $slack < [lindex [dict get $unit_worst $unit] 0]} {
    dict set unit_worst $unit [list $slack $pin]
  }
}
set rows {}
dict for {unit entry} $unit_worst {
  lappend rows [list $unit {*}$entry]
}
set channel [open $out/units.txt w]
foreach row [lsort -real -index 1 $rows] {
  lassign $row unit slack pin
  set text [format "unit %-28s ideal_slack %9.1f at %s" $unit $slack $pin]
  puts $channel $text
  puts "synth: $text"
}
close $channel

# Fail on a missed clock or crossing bound, so that the path is mended in the RTL
if {![dict get $options free_period] && $worst ne "none" && $worst < 0} {
  puts "synth: FAILED, $top misses the clock by [expr {-$worst}] ps (see $out/estimate.txt)"
  exit 1
}
if {[llength $crossing_missing] > 0} {
  puts "synth: FAILED, no timed path from [join $crossing_missing {, }] (see $out/crossing.txt)"
  exit 1
}
if {![dict get $options free_period] && $crossing ne "none" && $crossing < 0} {
  puts "synth: FAILED, $top misses the crossing bound by [expr {-$crossing}] ps (see $out/crossing.txt)"
  exit 1
}
puts "synth: done"
