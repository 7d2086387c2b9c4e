yosys -import

set files [list]
set list [open rtl/mh_cpr.f r]
foreach line [split [read $list] "\n"] {
  set line [string trim [regsub {//.*} $line ""]]
  if {$line ne ""} { lappend files $line }
}
close $list

set num_sc 8
set build build/elab
if {[info exists ::env(ELAB_BUILD)]} { set build $::env(ELAB_BUILD) }
if {[info exists ::env(NUM_SC)]} { set num_sc $::env(NUM_SC) }

read_slang {*}$files --top mh_cpr -G NUM_SC=$num_sc
hierarchy -check -top mh_cpr
yosys proc
opt_clean

# latches and set/reset flops are never intended in this design
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr} {t:$adff} {t:$adffe} {t:$aldff} {t:$aldffe}
# initial values would be dropped silently by the flow
select -assert-none a:init
# multiply driven nets and combinational loops
check -assert

# the front end ties an undriven variable to x, and the design never assigns x on purpose
set netlist [file join $build elab.il]
write_rtlil $netlist
set handle [open $netlist r]
set undriven 0
while {[gets $handle line] >= 0} {
  if {[regexp {^  connect \\\S+ [0-9]+'[01x]*x[01x]*$} $line]} {
    log "undriven: $line"
    incr undriven
  }
}
close $handle
if {$undriven > 0} { error "elab: $undriven undriven connections" }
log "elab: no latch, no initial value, no loop, no undriven or multiply driven net"
