source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics in $spef"
}
read_spef $spef

set block [ord::get_db_block]
set failures {}
set report [open $::env(REPORTS_DIR)/signoff.rpt w]

# routing
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] } { continue }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } { incr unrouted }
}
puts $report "unrouted nets $unrouted"
if { $unrouted > 0 } { lappend failures "$unrouted unrouted nets" }

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_report] } {
  error "no router DRC report in $drc_report"
}
set file [open $drc_report r]
set violations [regexp -all -line {^\s*violation type:} [read $file]]
close $file
puts $report "router drc violations $violations"
if { $violations > 0 } { lappend failures "$violations router DRC violations" }

# timing at both corners
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  set setup_tns [sta::total_negative_slack -corner $corner -max]
  set hold_tns [sta::total_negative_slack -corner $corner -min]
  puts $report [format "corner %s setup %.1f hold %.1f setup_tns %.1f hold_tns %.1f" \
    $corner $setup $hold $setup_tns $hold_tns]
  if { $setup < 0 } { lappend failures "setup slack $setup at $corner" }
  if { $hold < 0 } { lappend failures "hold slack $hold at $corner" }
  report_checks -path_delay max -corner $corner -group_path_count 20 -digits 1 \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 20 -digits 1 \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}

# cell area without fillers, against the core
set dbu [$block getDbUnitsPerMicron]
set area 0.0
set instances 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if { [$master isFiller] } { continue }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  incr instances
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $report [format "instances %d" $instances]
puts $report [format "area %.1f" $area]
puts $report [format "utilization %.1f" [expr { 100.0 * $area / $core_area }]]
close $report

if { [llength $failures] > 0 } {
  puts "signoff: FAIL, [join $failures {, }]"
} else {
  puts "signoff: pass"
}
