# Sign-off figures of a routed unit

set report_path $::env(SIGNOFF_REPORT)
set reports $::env(REPORTS_DIR)
set results $::env(RESULTS_DIR)
set failures {}

proc failed {text} {
  global failures
  lappend failures $text
  puts "signoff: $text"
}

# Tell whether a result was written by this run, not left by an earlier one
proc current {name} {
  global results
  set start $results/1_synth.odb
  set path $results/$name
  return [expr {[file exists $start] && [file exists $path] && [file mtime $path] >= [file mtime $start]}]
}

# Take the finished layout, or the routed one where the last step failed
source $::env(SCRIPTS_DIR)/load.tcl
if {[current 6_final.odb] && [current 6_final.sdc]} {
  load_design 6_final.odb 6_final.sdc
} elseif {[current 5_route.odb] && [current 5_route.sdc]} {
  failed "the flow stopped after routing, figures are from 5_route.odb"
  load_design 5_route.odb 5_route.sdc
} else {
  failed "the flow stopped before routing"
  set channel [open $report_path w]
  puts $channel [format "%-26s %s" failure [lindex $failures 0]]
  puts $channel [format "%-26s %s" result fail]
  close $channel
  exit 0
}

# Read the extracted wires at both corners
set spef $results/6_final.spef
if {![current 6_final.spef] || ![current 6_final.sdc]} {
  failed "no extracted parasitics in $spef"
} else {
  foreach corner $::env(CORNERS) {
    read_spef -corner $corner $spef
  }
}

# Count the cells, leaving out fill and taps
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] ni {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    incr cells
  }
}

# Check that every signal net with two or more pins has wires
set nets 0
set routed 0
set open_nets {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  } elseif {[llength $open_nets] < 10} {
    lappend open_nets [$net getName]
  }
}
if {$nets == 0 || $routed != $nets} {
  failed "[expr {$nets - $routed}] of $nets nets have no wires: [join $open_nets {, }]"
}

# Count the router's violations, refusing any line of another form. Each
# violation is a type line, then source and comment lines, then its box.
proc read_violations {path} {
  set channel [open $path]
  set lines [split [read $channel] "\n"]
  close $channel
  set count 0
  set open_record 0
  set number 0
  set number_form {-?[0-9]+(?:\.[0-9]+)?}
  set box "^\\s*bbox = \\(\\s*$number_form,\\s*$number_form\\s*\\) - \\(\\s*$number_form,\\s*$number_form\\s*\\) on Layer \\S+\\s*$"
  foreach line $lines {
    incr number
    if {[string trim $line] eq ""} {
      continue
    }
    if {[regexp {^violation type: \S} $line]} {
      if {$open_record} {
        error "line $number: violation [expr {$count}] has no box"
      }
      incr count
      set open_record 1
    } elseif {$open_record && [regexp {^\s+(srcs|comment):} $line]} {
      continue
    } elseif {$open_record && [regexp $box $line]} {
      set open_record 0
    } else {
      error "line $number does not parse: [string range $line 0 79]"
    }
  }
  if {$open_record} {
    error "violation $count has no box"
  }
  return $count
}

set drc_report $reports/5_route_drc.rpt
set violations ""
if {![file exists $drc_report]} {
  failed "no router DRC report $drc_report"
} elseif {![current 5_1_grt.odb] || [file mtime $drc_report] < [file mtime $results/5_1_grt.odb]} {
  failed "the router DRC report $drc_report was not written by this run"
} elseif {[catch {read_violations $drc_report} count]} {
  failed "router DRC report $drc_report: $count"
} else {
  set violations $count
  if {$violations > 0} {
    failed "$violations router DRC violations in $drc_report"
  }
}

# Check the final layout against the rules again, fill and all
set final_report $reports/6_signoff_drc.rpt
set final_violations ""
file delete $final_report
drt::check_drc -output_file $final_report
if {![file exists $final_report]} {
  failed "no DRC report of the final layout $final_report"
} elseif {[catch {read_violations $final_report} count]} {
  failed "DRC report $final_report: $count"
} else {
  set final_violations $count
  if {$final_violations > 0} {
    failed "$final_violations DRC violations in the final layout, listed in $final_report"
  }
}

# Time setup and hold at each corner
set slacks {}
foreach corner $::env(CORNERS) {
  foreach {check option} {setup -max hold -min} {
    set slack [worst_slack $option -corner $corner]
    if {$slack eq "" || ![string is double -strict $slack] || abs($slack) > 1e20} {
      failed "no $check slack at $corner"
      set slack ""
    } elseif {$slack < 0} {
      failed "$check slack at $corner is [format %.1f $slack] ps"
    }
    lappend slacks $check $corner $slack
    report_checks -path_delay [string range $option 1 end] -corner $corner -group_path_count 5 \
      -fields {slew cap fanout} -digits 1 > $reports/signoff_${check}_$corner.rpt
  }
}

# Write the figures
set channel [open $report_path w]
puts $channel [format "%-26s %s" unit $::env(DESIGN_NAME)]
puts $channel [format "%-26s %s" cells $cells]
puts $channel [format "%-26s %s" "RAM macros" $macros]
puts $channel [format "%-26s %s" "nets routed" "$routed of $nets"]
puts $channel [format "%-26s %s" "router DRC violations" $violations]
puts $channel [format "%-26s %s" "final DRC violations" $final_violations]
foreach {check corner slack} $slacks {
  set shown [expr {$slack eq "" ? "missing" : [format %.1f $slack]}]
  puts $channel [format "%-26s %s" "$check slack $corner (ps)" $shown]
}
foreach text $failures {
  puts $channel [format "%-26s %s" failure $text]
}
puts $channel [format "%-26s %s" result [expr {[llength $failures] == 0 ? "pass" : "fail"}]]
close $channel
