source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics in $spef"
}
read_spef $spef

set failures {}

# routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] } { continue }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } { incr unrouted }
}
puts "signoff: unrouted nets $unrouted"
if { $unrouted > 0 } { lappend failures "$unrouted unrouted nets" }

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_report] } {
  error "no router DRC report in $drc_report"
}
set file [open $drc_report r]
set violations [regexp -all -line {^\s*violation type:} [read $file]]
close $file
puts "signoff: router DRC violations $violations"
if { $violations > 0 } { lappend failures "$violations router DRC violations" }

# timing at both corners
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts [format "signoff: corner %s setup slack %.1f hold slack %.1f" $corner $setup $hold]
  if { $setup < 0 } { lappend failures "setup slack $setup at $corner" }
  if { $hold < 0 } { lappend failures "hold slack $hold at $corner" }
  report_checks -path_delay max -corner $corner -digits 1 \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -digits 1 \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}

set instances [llength [[ord::get_db_block] getInsts]]
puts "signoff: instances $instances"

if { [llength $failures] > 0 } {
  error "signoff failed: [join $failures {, }]"
}
puts "signoff: pass"
