set design $::env(DESIGN)
set report_file $::env(TIMING_REPORT)
set models [expr { [info exists ::env(MODELS)] ? $::env(MODELS) : {} }]

foreach lib $::env(STA_LIB_FILES) {
  read_liberty $lib
}

# A black box that the netlist still defines as an empty module would hide
# its timing model, so such definitions are cut out before reading. The
# timer takes no parameters on instances either. Those of a black box are
# its local parameters or the NUM_SC that its own run was given, so they are
# dropped.
set netlist $::env(NETLIST)
foreach model $models {
  read_liberty [file join $::env(MODEL_DIR) $model.lib]
}
if { [llength $models] > 0 } {
  set netlist [file rootname $report_file].v
  set source [open $::env(NETLIST) r]
  set copy [open $netlist w]
  set skip 0
  set in_parameters 0
  set attributes {}
  while { [gets $source line] >= 0 } {
    if { $in_parameters } {
      if { [regexp {^\s*\)\s+(\S.*)$} $line -> rest] } {
        puts $copy "  $rest"
        set in_parameters 0
      }
      continue
    }
    if { !$skip && [regexp {^\s+(\S+) #\($} $line -> name] && $name in $models } {
      foreach attribute $attributes { puts $copy $attribute }
      set attributes {}
      puts $copy "  $name"
      set in_parameters 1
      continue
    }
    if { !$skip && [string match "(\\**" $line] } {
      lappend attributes $line
      continue
    }
    if { [regexp {^module\s+(\\\S+|[^\s(]+)} $line -> name] } {
      set skip [expr { [string trimleft $name "\\"] in $models }]
    }
    if { !$skip } {
      foreach attribute $attributes { puts $copy $attribute }
      puts $copy $line
    }
    set attributes {}
    if { $skip && [string match "endmodule*" $line] } { set skip 0 }
  }
  close $source
  close $copy
}

read_verilog $netlist
if { $netlist ne $::env(NETLIST) } { file delete $netlist }
link_design $design
read_sdc $::env(SDC_FILE)

set out [open $report_file w]

proc section { out title } {
  puts $out "== $title"
}

proc value_or { values key default } {
  if { [dict exists $values $key] } { return [dict get $values $key] }
  return $default
}

proc picoseconds { seconds } {
  return [format "%.1f" [expr { $seconds * 1e12 }]]
}

set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] { lappend clock_sources [get_full_name $source] }
}

proc compare_slack { first second } {
  return [expr { [$first slack] < [$second slack] ? -1 : [$first slack] > [$second slack] }]
}

# worst setup path to or from a set of cells, in one line
proc worst_path { direction objects } {
  if { [llength $objects] == 0 } { return "no cells" }
  set ends [find_timing_paths -$direction $objects -path_delay max -group_path_count 1]
  if { [llength $ends] == 0 } { return "no constrained path" }
  set path_end [lindex [lsort -command compare_slack $ends] 0]
  set start ""
  foreach pin [lreverse [[$path_end path] pins]] {
    set start [get_full_name $pin]
    if { ![get_property $pin is_register_clock] && [lsearch -exact $::clock_sources $start] < 0 } { break }
  }
  set end [get_full_name [$path_end pin]]
  return "[picoseconds [$path_end slack]] $start -> $end"
}

# leaf cells and model instances per unit, registers and models as path ends
set registers [dict create]
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
set unit_cells [dict create]
set unit_area [dict create]
set unit_module [dict create]
set unit_members [dict create]
set unit_models [dict create]
foreach cell [get_cells -hierarchical *] {
  set name [get_full_name $cell]
  set path [split $name "/"]
  if { [get_property $cell is_hierarchical] } {
    if { [llength $path] == 1 } {
      dict set unit_module $name [get_property $cell ref_name]
    }
    continue
  }
  set unit [expr { [llength $path] > 1 ? [lindex $path 0] : "(top)" }]
  set ref [get_property $cell ref_name]
  if { $ref in $models || [dict exists $registers $name] } {
    dict lappend unit_members $unit $cell
  }
  if { $ref in $models } {
    dict set unit_models $unit $ref [expr { [value_or [value_or $unit_models $unit {}] $ref 0] + 1 }]
    continue
  }
  dict incr unit_cells $unit
  set area [get_property [get_lib_cells -of_objects $cell] area]
  dict set unit_area $unit [expr { [value_or $unit_area $unit 0.0] + $area }]
}
set units [lsort -unique [concat [dict keys $unit_cells] [dict keys $unit_models]]]

section $out "cells per unit"
set total_cells 0
set total_area 0.0
foreach unit $units {
  set module [value_or $unit_module $unit $design]
  set cells [value_or $unit_cells $unit 0]
  set area [value_or $unit_area $unit 0.0]
  puts $out [format "%-20s %-24s %10d %14.2f" $unit $module $cells $area]
  incr total_cells $cells
  set total_area [expr { $total_area + $area }]
}
puts $out [format "%-20s %-24s %10d %14.2f" total $design $total_cells $total_area]

section $out "models per unit"
foreach unit $units {
  dict for {model count} [value_or $unit_models $unit {}] {
    puts $out [format "%-20s %-24s %10d" $unit $model $count]
  }
}
puts $out "end"

section $out "paths per unit"
foreach unit $units {
  set members [value_or $unit_members $unit {}]
  puts $out [format "%-20s to   %s" $unit [worst_path to $members]]
  puts $out [format "%-20s from %s" $unit [worst_path from $members]]
}
puts $out [format "%-20s to   %s" "(outputs)" [worst_path to [all_outputs]]]
puts $out [format "%-20s from %s" "(inputs)" [worst_path from [all_inputs -no_clocks]]]

section $out "unconstrained endpoints"
close $out
check_setup -verbose -unconstrained_endpoints >> $report_file
set out [open $report_file a]
puts $out "end"

section $out "worst slack"
close $out
report_wns -digits 1 >> $report_file
report_tns -digits 1 >> $report_file

set out [open $report_file a]
section $out "worst endpoints"
close $out
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end -digits 1 >> $report_file

set out [open $report_file a]
section $out "worst path"
close $out
report_checks -path_delay max -format full_clock_expanded \
  -fields {slew cap fanout input_pins} -digits 1 >> $report_file

if { [info exists ::env(MODEL_FILE)] } {
  write_timing_model -library_name ${design}_model -cell_name $design $::env(MODEL_FILE)
}
