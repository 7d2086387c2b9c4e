lassign $argv report_dir design modules summary_file title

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

# own cells, models, worst path and unit lines of one timing run
proc read_run { file_name } {
  set sections [read_sections $file_name]
  set units [require $sections "cells per unit" {^total\s+\S+\s+\d+}]
  set models [require $sections "models per unit" {^end$}]
  set paths [require $sections "paths per unit" {^\S+\s+(to|from)\s}]
  set unconstrained [require $sections "unconstrained endpoints" {^end$}]
  require $sections "worst slack" {^wns }
  require $sections "worst endpoints" {\((MET|VIOLATED)\)$}
  set path [join [require $sections "worst path" {slack \((MET|VIOLATED)\)}] "\n"]

  if { ![regexp {Startpoint: (\S+)} $path -> startpoint]
    || ![regexp {Endpoint: (\S+)} $path -> endpoint]
    || ![regexp {(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)} $path -> slack] } {
    error "worst path in $file_name has no startpoint, endpoint or slack"
  }

  set run [dict create slack $slack path "$startpoint -> $endpoint" paths $paths unconstrained 0]
  foreach line $unconstrained {
    if { [regexp {There (?:is|are) (\d+) unconstrained endpoint} $line -> count] } {
      dict set run unconstrained $count
    }
  }
  if { [llength $unconstrained] > 1 && [dict get $run unconstrained] == 0 } {
    error "unconstrained endpoints in $file_name are listed without a count"
  }
  set unit_cells {}
  foreach line $units {
    lassign $line unit module cells area
    if { $unit eq "total" } {
      dict set run cells $cells
      dict set run area $area
    } else {
      lappend unit_cells [list $unit $module $cells $area]
    }
  }
  dict set run units $unit_cells
  set unit_models {}
  foreach line $models {
    if { $line eq "end" } { continue }
    lassign $line unit model count
    lappend unit_models [list $unit $model $count]
  }
  dict set run models $unit_models
  return $run
}

# cells and area of one instance, models expanded
proc expand { runs name } {
  set run [dict get $runs $name]
  set cells [dict get $run cells]
  set area [dict get $run area]
  foreach entry [dict get $run models] {
    lassign $entry unit model count
    lassign [expand $runs $model] model_cells model_area
    incr cells [expr { $count * $model_cells }]
    set area [expr { $area + $count * $model_area }]
  }
  return [list $cells $area]
}

proc instances { runs name parent } {
  if { $name eq $parent } { return 1 }
  set total 0
  foreach entry [dict get $runs $parent models] {
    lassign $entry unit model count
    incr total [expr { $count * [instances $runs $name $model] }]
  }
  return $total
}

set runs [dict create]
foreach module [concat $modules [list $design]] {
  dict set runs $module [read_run [file join $report_dir $module.rpt]]
}

set out [open $summary_file w]
puts $out $title
puts $out ""
set row "%-18s %9s %10s %13s %10s %9s  %s"
puts $out [format $row module instances cells "area um2" "slack ps" untimed "worst path"]
set worst_slack ""
foreach module [concat $modules [list $design]] {
  set run [dict get $runs $module]
  lassign [expand $runs $module] cells area
  set count [instances $runs $module $design]
  if { $count == 0 } { error "module $module is not instantiated in $design" }
  puts $out [format $row $module $count $cells [format "%.1f" $area] [dict get $run slack] \
    [dict get $run unconstrained] [dict get $run path]]
  if { $worst_slack eq "" || [dict get $run slack] < $worst_slack } {
    set worst_slack [dict get $run slack]
    set worst_module $module
  }
}
puts $out ""

set top [dict get $runs $design]
lassign [expand $runs $design] total_cells total_area
puts $out "$design: [format %d $total_cells] cells, [format %.1f $total_area] um2,\
  worst setup slack $worst_slack ps in $worst_module"
puts $out ""

puts $out "cells per unit (instance, module, cells, area in um2):"
foreach entry [dict get $top units] {
  lassign $entry unit module cells area
  foreach model_entry [dict get $top models] {
    lassign $model_entry model_unit model count
    if { $model_unit ne $unit } { continue }
    lassign [expand $runs $model] model_cells model_area
    incr cells [expr { $count * $model_cells }]
    set area [expr { $area + $count * $model_area }]
  }
  puts $out [format "  %-18s %-18s %10d %13.1f" $unit $module $cells $area]
}
puts $out ""

puts $out "worst setup path of $design per unit (slack in ps, start -> end):"
foreach line [dict get $top paths] { puts $out "  $line" }
close $out
