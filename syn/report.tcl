lassign $argv timing_report summary_file title

proc read_sections { file_name } {
  if { ![file readable $file_name] } {
    error "report $file_name is missing"
  }
  set file [open $file_name r]
  set sections [dict create]
  set current ""
  foreach line [split [read $file] "\n"] {
    if { [regexp {^== (.*)$} $line -> current] } {
      dict set sections $current {}
      continue
    }
    if { $current ne "" && [string trim $line] ne "" } {
      dict lappend sections $current $line
    }
  }
  close $file
  return $sections
}

proc require { sections title pattern } {
  if { ![dict exists $sections $title] } {
    error "section '$title' is missing"
  }
  set lines [dict get $sections $title]
  if { [lsearch -regexp $lines $pattern] < 0 } {
    error "section '$title' has no line matching '$pattern'"
  }
  return $lines
}

set sections [read_sections $timing_report]
set units [require $sections "cells per unit" {^total\s+\S+\s+\d+}]
set slack [require $sections "worst slack" {^wns }]
set endpoints [require $sections "worst endpoints" {\((MET|VIOLATED)\)$}]
set path [require $sections "worst path" {slack \((MET|VIOLATED)\)}]

# worst path in one line
regexp {Startpoint: (\S+)} [join $path "\n"] -> startpoint
regexp {Endpoint: (\S+)} [join $path "\n"] -> endpoint
regexp {(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)} [join $path "\n"] -> path_slack status
if { ![info exists startpoint] || ![info exists endpoint] || ![info exists path_slack] } {
  error "worst path has no startpoint, endpoint or slack"
}

set out [open $summary_file w]
puts $out $title
puts $out ""
puts $out "cells per unit (instance, module, cells, area in um2):"
foreach line $units { puts $out "  $line" }
puts $out ""
foreach line $slack { puts $out $line }
puts $out ""
puts $out "worst path: $startpoint -> $endpoint, slack $path_slack ps ($status)"
puts $out ""
puts $out "worst endpoints (required, arrival, slack in ps):"
foreach line $endpoints {
  if { [regexp {\((MET|VIOLATED)\)$} $line] } { puts $out "  $line" }
}
close $out
