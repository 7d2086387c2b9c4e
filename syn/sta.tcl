set design $::env(DESIGN)
set report_file $::env(TIMING_REPORT)

foreach lib $::env(STA_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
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

# cells per unit
set unit_cells [dict create]
set unit_area [dict create]
set unit_module [dict create]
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
  dict incr unit_cells $unit
  set area [get_property [get_lib_cells -of_objects $cell] area]
  dict set unit_area $unit [expr { [value_or $unit_area $unit 0.0] + $area }]
}

section $out "cells per unit"
set total_cells 0
set total_area 0.0
foreach unit [lsort [dict keys $unit_cells]] {
  set module [value_or $unit_module $unit $design]
  set cells [dict get $unit_cells $unit]
  set area [dict get $unit_area $unit]
  puts $out [format "%-16s %-20s %10d %14.2f" $unit $module $cells $area]
  incr total_cells $cells
  set total_area [expr { $total_area + $area }]
}
puts $out [format "%-16s %-20s %10d %14.2f" total $design $total_cells $total_area]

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
