set top $::env(DESIGN_NAME)

proc select_pattern { name } {
  return [string map {[ \\[ ] \\] * \\* ? \\?} $name]
}

proc module_names { } {
  return [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]
}

# RTLIL of one module without its name and source locations
proc module_body { name } {
  set text [tee -q -s result.string dump [select_pattern $name]]
  set body {}
  foreach line [split $text "\n"] {
    set trimmed [string trim $line]
    if { [string match "autoidx *" $trimmed] } { continue }
    if { [string match "module *" $trimmed] } { continue }
    if { [string match "attribute \\src *" $trimmed] } { continue }
    if { [string match "attribute \\hdlname *" $trimmed] } { continue }
    lappend body $trimmed
  }
  return [join $body "\n"]
}

# The frontend elaborates every instance into a module of its own, so
# identical per-subcarrier instances are merged here, bottom up, to have
# each one synthesized once. Generated names are numbered per module first,
# because their global counters differ between identical modules.
yosys rename -enumerate
set merged 1
while { $merged } {
  set merged 0
  set first_of [dict create]
  foreach name [lsort [module_names]] {
    if { $name eq $top } { continue }
    set key "[lindex [split $name "\$"] 0]\n[module_body $name]"
    if { [dict exists $first_of $key] } {
      chtype -map $name [dict get $first_of $key]
      set merged 1
    } else {
      dict set first_of $key $name
    }
  }
  hierarchy -top $top
}

# short names for modules with one variant
set variants [dict create]
foreach name [module_names] {
  dict lappend variants [lindex [split $name "\$"] 0] $name
}
dict for {base names} $variants {
  set name [lindex $names 0]
  if { [llength $names] == 1 && $name ne $base && $base ne $top } {
    yosys rename $name $base
    chtype -map $name $base
  }
}
hierarchy -top $top

# Constant tables turn into read-only memories, which the memory size check
# refuses above 4,096 bits. They are mapped to logic here, so only writable
# memories reach that check and the RAM macros.
yosys proc
memory_bmux2rom
memory_collect
memory_map t:\$mem_v2 r:WR_PORTS=0 %i
