set opt [dict create -top "" -f "" -sdc "" -out build/synth -threads 1 -reset ""]
set libs {}
set dont_use {}
foreach {key value} $argv {
  switch -- $key {
    -lib { lappend libs $value }
    -dont_use { lappend dont_use $value }
    -top - -f - -sdc - -out - -threads - -reset { dict set opt $key $value }
    default { error "unknown option $key" }
  }
}
foreach key {-top -f -sdc -reset} {
  if {[dict get $opt $key] eq ""} { error "missing option $key" }
}
if {![llength $libs]} { error "no -lib given" }
set out [dict get $opt -out]
file mkdir $out

# sources from the file list
set sources {}
set list [open [dict get $opt -f]]
foreach line [split [read $list] "\n"] {
  regsub {//.*} $line {} line
  set line [string trim $line]
  if {$line ne ""} { lappend sources $line }
}
close $list

# libraries and design
# the first library sets the time unit, so the macros' (ns) must follow the cells' (ps)
foreach lib $libs { read_liberty $lib }
if {[llength $dont_use]} { set_dont_use $dont_use }
set_thread_count [dict get $opt -threads]
set reset [dict get $opt -reset]
set_reset_inputs $reset
read_rtl -top [dict get $opt -top] {*}$sources
read_sdc [dict get $opt -sdc]
if {![llength [all_clocks]]} { error "the constraints create no clock" }

# gatesyn trades every picosecond its layout estimate leaves for area, and times before
# placement with ideal clocks and fan-out wires, so the aim keeps 15% of the period free
set_layout_estimate -figures {aim 0.85}
synthesize
write_netlist $out/[dict get $opt -top].v

# whole design
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 20 -format end > $out/worst_paths.txt
report_checks >> $out/worst_paths.txt

proc figure {file name} {
  set text [read [set channel [open $file]]]
  close $channel
  if {![regexp -line "^$name (\\S+)" $text -> value]} { error "no '$name' in $file" }
  return $value
}

proc worst_slack {file} {
  set text [read [set channel [open $file]]]
  close $channel
  if {[regexp {slack (-?[0-9.]+)} $text -> value]} { return $value }
  return "untimed"
}

# units by their top-level instance
# After synthesis the netlist is flat and only registers and macros keep the path of their
# instance, so a unit's gates cannot be counted, and the column counts its registers.
set units {}
set top_registers 0
foreach cell [all_registers -cells] {
  if {[get_property $cell is_macro]} { continue }
  set name [get_full_name $cell]
  set dot [string first . $name]
  if {$dot > 0} {
    dict incr units [string range $name 0 [expr {$dot - 1}]]
  } else {
    incr top_registers
  }
}
set unit_registers $top_registers
foreach unit [dict keys $units] { incr unit_registers [dict get $units $unit] }
if {$unit_registers != [figure $out/results.txt registers]} {
  error "registers by unit add up to $unit_registers, not [figure $out/results.txt registers]"
}
set rows {}
foreach unit [lsort [dict keys $units]] {
  set file $out/paths_$unit.txt
  report_checks -to [get_cells $unit.*] -path_count 10 -format end > $file
  report_checks -to [get_cells $unit.*] >> $file
  lappend rows [list $unit [dict get $units $unit] [worst_slack $file]]
}
if {$top_registers} { lappend rows [list "(top)" $top_registers -] }
foreach {group ends} [list inputs [list -from [all_inputs -no_clocks]] outputs [list -to [all_outputs]]] {
  set file $out/paths_$group.txt
  report_checks {*}$ends -path_count 10 -format end > $file
  report_checks {*}$ends >> $file
  lappend rows [list "($group)" - [worst_slack $file]]
}

# paths from the reset port
# A false path from the reset leaves none, and the reset's gates on valids and readies then go
# untimed with its fan-out, so the run fails unless some path from it is timed and met.
set file $out/paths_reset.txt
report_checks -from [get_ports $reset] -path_count 10 -format end > $file
report_checks -from [get_ports $reset] >> $file
set reset_slack [worst_slack $file]
set reset_end "-"
set text [read [set channel [open $file]]]
close $channel
regexp -line {^Endpoint (\S+), slack} $text -> reset_end
set reset_fanout [get_property [get_nets -of_objects [get_ports $reset]] fanout]
lappend rows [list "($reset)" - $reset_slack]

# summary
set clock [lindex [all_clocks] 0]
set macros [get_cells -filter "is_macro == true" *]
set summary [open $out/summary.txt w]
puts $summary "top [dict get $opt -top], clock [get_full_name $clock]\
  period [get_property $clock period] ps, all times in ps"
puts $summary "cells [figure $out/results.txt cells] ([figure $out/results.txt registers] registers,\
  [llength $macros] macros)"
puts $summary "area [figure $out/results.txt area] (macros included)"
puts $summary "worst slack [figure $out/results.txt {worst slack}],\
  total negative slack [figure $out/results.txt {total negative slack}]"
puts $summary [format "%-12s %9s %12s" unit registers "worst slack"]
foreach row $rows { puts $summary [format "%-12s %9s %12s" {*}$row] }
puts $summary "reset $reset: fan-out $reset_fanout, worst slack $reset_slack, worst endpoint $reset_end"
close $summary

if {$reset_slack eq "untimed"} {
  error "no path from $reset is timed"
}
if {$reset_slack < 0} {
  error "a path from $reset has negative slack ($reset_slack)"
}
