# Layout netlist of one unit

lassign $argv unit out_dir threads
set top mrs_top
set block_list rtl/mrs.f
set top_source rtl/top/mrs_top.sv

proc fail {message} {
  puts "== pnr: FAIL: $message"
  exit 1
}

proc note {message} {
  puts "== pnr: $message"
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

if {$unit eq "" || $out_dir eq "" || $threads eq ""} {
  fail "usage: pnr_netlist.tcl UNIT OUT_DIR THREADS"
}
foreach variable {SYNTH_LIBS SYNTH_LEFS DONT_USE_CELLS SYNTH_SDC} {
  if {![info exists env($variable)] || $env($variable) eq ""} {
    fail "$variable is not set"
  }
}
file mkdir $out_dir

# Find the units that the top instantiates
set units {}
set channel [open $top_source]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^\s+(mrs_[a-z0-9_]+)\s+u_[a-z0-9_]+\s*\($} $line -> module]} {
    lappend units $module
  }
}
close $channel
if {[lsearch -exact $units $unit] < 0} {
  fail "$unit is not a unit of $top (units: [join $units {, }])"
}

# Read the libraries, cells first as they set the time unit
set_thread_count $threads
foreach library $env(SYNTH_LIBS) {
  read_liberty $library
}
read_lef {*}$env(SYNTH_LEFS)
set_dont_use $env(DONT_USE_CELLS)

# Leave the other units as boxes and keep this one with the ports of its text.
# The interfaces give the unit its widths, so it is built in its place in the
# top, and nothing crosses its border, which lets layout take it as a top.
foreach module $units {
  if {$module ne $unit} {
    read_rtl -blackbox $module
  }
}
set_keep_hierarchy -ports $unit
set sources [read_list $block_list]
read_rtl -top $top -ignore_assertions {*}$sources
set_design_rules -same_polarity
read_sdc $env(SYNTH_SDC)

# Lengthen paths between registers by 5%, so that a path met here keeps that margin for layout
set_layout_estimate -figures {derate 0.05}

note "synthesizing $unit inside $top with $threads threads"
synthesize -stages $out_dir/stages
write_netlist $out_dir/netlist.v

# Split the netlist into the unit and the rest of the top
set channel [open $out_dir/netlist.v]
set text [read $channel]
close $channel
set unit_text ""
set rest_text ""
foreach block [regexp -all -inline {module [^\n]*?\n.*?\nendmodule\n} $text] {
  if {[regexp "^module $unit\\(" $block]} {
    append unit_text $block "\n"
  } else {
    append rest_text $block "\n"
  }
}
if {$unit_text eq ""} {
  fail "no module $unit in $out_dir/netlist.v"
}
set channel [open $out_dir/unit.v w]
puts -nonewline $channel $unit_text
close $channel
set channel [open $out_dir/top_rest.v w]
puts -nonewline $channel $rest_text
close $channel

# Count the unit's cells and ports
set cells [regexp -all -line {^\s+[A-Za-z][A-Za-z0-9_]*\s+\S+\s*\($} $unit_text]
set ports 0
foreach {line width} [regexp -all -inline -line {^\s+(?:input|output|inout)\s+(\[\d+:\d+\])?} $unit_text] {
  if {[regexp {\[(\d+):(\d+)\]} $width -> high low]} {
    incr ports [expr {abs($high - $low) + 1}]
  } else {
    incr ports
  }
}
# Record the sources and boxes for the equivalence check
set channel [open $out_dir/sources.txt w]
puts $channel [join $sources "\n"]
close $channel
set channel [open $out_dir/boxes.txt w]
puts $channel [join [lsearch -all -inline -exact -not $units $unit] "\n"]
close $channel

set channel [open $out_dir/netlist.txt w]
puts $channel "unit      $unit"
puts $channel "cells     $cells"
puts $channel "port bits $ports"
close $channel
note "$unit: $cells cells, $ports port bits, netlist in $out_dir/unit.v"
