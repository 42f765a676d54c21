# Synthesis and timing of the block or one unit

lassign $argv unit out_dir threads effort
set top mrs_top
set block_list rtl/mrs.f
set top_source rtl/top/mrs_top.sv
set path_count 10

proc fail {message} {
  puts "== synth: FAIL: $message"
  exit 1
}

proc note {message} {
  puts "== synth: $message"
}

# Read a file list, following -f
proc read_list {path} {
  set words {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend words {*}[read_list [string trim [string range $line 3 end]]]
    } else {
      lappend words $line
    }
  }
  close $channel
  return $words
}

proc read_report {path} {
  if {![file exists $path] || [file size $path] == 0} {
    fail "report $path is missing or empty"
  }
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

proc number_after {text label path} {
  if {![regexp -line "^$label (\[-0-9.e+\]+)\$" $text -> value]} {
    fail "no '$label' line in $path"
  }
  return $value
}

# Register and port names without the cell tag and pin
proc point_name {pin} {
  regsub {\$_[A-Z0-9_]+_(/[A-Z]+)?$} $pin {} name
  return $name
}

if {$unit eq "" || $out_dir eq "" || $threads eq ""} {
  fail "usage: synth.tcl TOP_OR_UNIT OUT_DIR THREADS \[EFFORT\]"
}
if {$effort eq ""} {
  set effort medium
}
foreach variable {SYNTH_LIBS SYNTH_LEFS DONT_USE_CELLS SYNTH_SDC} {
  if {![info exists env($variable)] || $env($variable) eq ""} {
    fail "$variable is not set"
  }
}
file mkdir $out_dir

# gatesyn writes its notes to standard error, which make logs here
set log_path $out_dir/synth.log

# Find the units that the top instantiates
set units {}
set instances [dict create]
set channel [open $top_source]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^\s+(mrs_[a-z0-9_]+)\s+(u_[a-z0-9_]+)\s*\($} $line -> module instance]} {
    lappend units $module
    dict set instances $module $instance
  }
}
close $channel
if {[llength $units] == 0} {
  fail "no unit instance found in $top_source"
}

# Time one unit inside the top, with the other units as black boxes
set boxes {}
if {$unit ne $top} {
  if {[lsearch -exact $units $unit] < 0} {
    fail "$unit is not a unit of $top (units: [join $units {, }])"
  }
  foreach module $units {
    if {$module ne $unit} {
      lappend boxes $module
    }
  }
  note "$unit inside $top, other units as black boxes"
} else {
  note "$top, all units"
}

# Read cells first, as the first library sets the time unit (ps), then the macros
set_thread_count $threads
foreach library $env(SYNTH_LIBS) {
  read_liberty $library
}
read_lef {*}$env(SYNTH_LEFS)
set_dont_use $env(DONT_USE_CELLS)

# Read the design and the constraints
foreach module $boxes {
  read_rtl -blackbox $module
}
read_rtl -top $top -ignore_assertions {*}[read_list $block_list]
set_design_rules -same_polarity
read_sdc $env(SYNTH_SDC)

# Lengthen paths between registers by 5%, so that a path met here keeps that margin for layout
set_layout_estimate -figures {derate 0.05}

# Synthesize
note "synthesizing with $threads threads at $effort effort"
synthesize -effort $effort

# Write the netlist and the reports
write_netlist $out_dir/$unit.v
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count $path_count > $out_dir/paths.rpt
report_checks -slack_max 0 -path_count 100000 -format end > $out_dir/failing.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_check_types > $out_dir/design_rules.rpt

# Read back the figures, failing on a missing line
set results [read_report $out_dir/results.rpt]
set cells [number_after $results cells $out_dir/results.rpt]
set registers [number_after $results registers $out_dir/results.rpt]
set area [number_after $results area $out_dir/results.rpt]
set worst [number_after $results "worst slack" $out_dir/results.rpt]
set total [number_after $results "total negative slack" $out_dir/results.rpt]

set macros 0
foreach cell [get_cells -filter {is_macro == true}] {
  if {[lsearch -exact $boxes [get_property $cell ref_name]] < 0} {
    incr macros
  }
}
set cells [expr {$cells - [llength $boxes]}]

set failing 0
foreach line [split [read_report $out_dir/failing.rpt] "\n"] {
  if {[string match "Endpoint *" $line]} {
    incr failing
  }
}

# Tell the top's wiring from the unit's paths. mrs_top holds no logic, so a
# path that neither starts nor ends in the unit and whose end no cell drives
# runs only along wires between black-box pins and ports. Its slack rests on
# the guessed times of the box pins alone, and make synth times it with the
# real units, so it is listed but does not count for the unit. A path through
# the unit's logic from one of its inputs to one of its outputs still counts.
set unit_prefix [expr {$unit eq $top ? "" : "[dict get $instances $unit]."}]

proc in_unit {point} {
  global unit_prefix
  return [expr {$unit_prefix ne "" && [string match "$unit_prefix*" $point]}]
}

proc end_object {point} {
  if {[string first / $point] >= 0} {
    return [get_pins -quiet $point]
  }
  return [get_ports -quiet $point]
}

proc wiring_only {start end} {
  global unit_prefix boxes
  if {$unit_prefix eq "" || [in_unit $start] || [in_unit $end]} {
    return 0
  }
  set object [end_object $end]
  if {[llength $object] == 0} {
    note "no pin or port $end to trace; its path counts for the unit"
    return 0
  }
  foreach cell [get_fanin -to $object -only_cells] {
    if {[lsearch -exact $boxes [get_property $cell ref_name]] < 0} {
      return 0
    }
  }
  return 1
}

# Shorten the estimate's latest paths to start, end and the cells between

set estimate [read_report $out_dir/estimate.rpt]
set short [open $out_dir/paths_short.rpt w]
puts $short [format "%9s  %5s  %s" slack cells "module: start -> end: cells by kind"]
set estimate_slack ""
set estimate_path ""
set module $top
set path ""
foreach line [concat [split $estimate "\n"] {{}}] {
  if {[regexp {^Module (\S+): period} $line -> module]} {
  } elseif {[regexp {^Path from (\S+) to (\S+): .*, slack (-?[0-9.]+)$} $line -> start end slack]} {
    set path [list $start $end $slack]
    set kinds [dict create]
    set levels 0
  } elseif {$path ne "" && [regexp {^\s+[-0-9.]+\s+[-0-9.]+\s+[-0-9.]+\s+\d+\s+(\S+)} $line -> cell]} {
    if {$levels > 0 || ![string match "DFF*" $cell]} {
      regsub {x[0-9p]+_ASAP7_75t_[A-Z]+$} $cell {} kind
      dict incr kinds $kind
    }
    incr levels
  } elseif {$path ne "" && [string trim $line] eq ""} {
    lassign $path start end slack
    set start [point_name $start]
    set end [point_name $end]
    set counts {}
    set length 0
    foreach kind [lsort [dict keys $kinds]] {
      lappend counts "[dict get $kinds $kind] $kind"
      incr length [dict get $kinds $kind]
    }
    set glue [expr {$module eq $top && [wiring_only $start $end]}]
    if {!$glue && ($estimate_slack eq "" || $slack < $estimate_slack)} {
      set estimate_slack $slack
      set estimate_path [expr {$module eq $top ? "$start -> $end" : "$module: $start -> $end"}]
    }
    puts $short [format "%9.1f  %5d  %s: %s -> %s: %s%s" $slack $length $module \
      $start $end [join $counts ", "] [expr {$glue ? " (wiring of the top)" : ""}]]
    set path ""
  }
}
close $short
if {$estimate_slack eq ""} {
  fail "no path with a slack in $out_dir/estimate.rpt"
}

# Read gatesyn's own verdict (FLOW-040) and latest path (FLOW-046) back from
# the log. It can be lower than the estimate's paths, as it also times the
# whole design again with the estimate's wires. The notes pass through tee, so
# wait a little for them to reach the file.
proc last_note {log_path code} {
  set found ""
  if {[file exists $log_path]} {
    set channel [open $log_path]
    foreach line [split [read $channel] "\n"] {
      if {[string first "\[$code\]" $line] >= 0} {
        set found $line
      }
    }
    close $channel
  }
  return $found
}

set verdict ""
for {set waited 0} {$waited < 60} {incr waited} {
  set verdict [last_note $log_path FLOW-040]
  if {$verdict ne ""} {
    break
  }
  after 1000
}
if {$verdict eq ""} {
  fail "no FLOW-040 note in $log_path; run through make, which logs standard error there"
}
if {[regexp {the clock of [0-9]+ ps is missed by ([0-9.]+) ps} $verdict -> miss]} {
  set tool_slack [expr {-$miss}]
} elseif {[regexp {the clock of [0-9]+ ps is met with ([0-9.]+) ps to spare} $verdict -> spare]} {
  set tool_slack $spare
} else {
  fail "FLOW-040 gives no slack of one clock: $verdict"
}
set latest [last_note $log_path FLOW-046]
if {![regexp {the latest path runs from (\S+) to ([^,;[:space:]]+)} $latest -> start end]} {
  fail "no latest path in the FLOW-046 note of $log_path"
}
set start [point_name $start]
set end [point_name $end]
set tool_path "$start -> $end"
set tool_wiring [wiring_only $start $end]
if {$tool_wiring} {
  append tool_path " (wiring of the top, not counted)"
}

# Report the worse of the two figures, so that a run met by the estimate alone
# does not pass for met. FLOW-040 gives whole picoseconds, so the estimate is
# rounded for the comparison and kept when the two agree. When FLOW-040 comes
# from the top's wiring, it says nothing of the unit, and the estimate of the
# unit's own paths is the result.
if {$tool_wiring} {
  set result_slack $estimate_slack
  set result_path $estimate_path
  set result_source "layout estimate, as FLOW-040 comes from the top's wiring"
} elseif {$tool_slack < round($estimate_slack)} {
  set result_slack $tool_slack
  set result_path $tool_path
  set result_source "gatesyn's summary (FLOW-040)"
} else {
  set result_slack $estimate_slack
  set result_path $estimate_path
  set result_source "layout estimate"
}
set verdict_word [expr {$result_slack < 0 ? "missed" : "met"}]

# Summary
set summary [open $out_dir/summary.txt w]
puts $summary "design                          $unit"
puts $summary "effort                          $effort"
puts $summary "cells                           $cells"
puts $summary "registers                       $registers"
puts $summary "RAM macros                      $macros"
puts $summary "area (um2)                      $area"
puts $summary "worst setup slack (ps)          $result_slack"
puts $summary "clock                           $verdict_word"
puts $summary "worst path                      $result_path"
puts $summary "estimate slack (ps)             $estimate_slack"
puts $summary "estimate path                   $estimate_path"
puts $summary "FLOW-040 slack (ps)             $tool_slack"
puts $summary "FLOW-046 path                   $tool_path"
puts $summary "netlist worst slack (ps)        $worst"
puts $summary "netlist total negative (ps)     $total"
puts $summary "netlist failing endpoints       $failing"
close $summary

note "$unit: $cells cells, $registers registers, $macros RAM macros, area $area um2"
note "$unit: layout estimate $estimate_slack ps, $estimate_path"
note "$unit: FLOW-040 $tool_slack ps, FLOW-046 $tool_path"
note "$unit: worst setup slack $result_slack ps, clock $verdict_word (by $result_source)"
note "$unit: netlist before buffering: worst $worst ps, $failing failing endpoints"
note "$unit: reports in $out_dir"
