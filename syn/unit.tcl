yosys -import

set design $::env(DESIGN)

set files {}
set list [open $::env(FILE_LIST) r]
foreach line [split [read $list] "\n"] {
  set line [string trim [regsub {//.*} $line ""]]
  if { $line eq "" } { continue }
  if { [file pathtype $line] ne "absolute" } { set line [file join $::env(REPO_DIR) $line] }
  lappend files $line
}
close $list

set parameters {}
if { $::env(UNIT_NUM_SC) ne "-" } {
  set parameters [list -G NUM_SC=$::env(UNIT_NUM_SC)]
}

read_slang -D SYNTHESIS --ignore-assertions {*}$files --top $design {*}$parameters
hierarchy -check -top $design

# flat copy under its own name, the reference of the gate-level check
yosys proc
flatten
hierarchy -top $design
opt_clean
yosys rename $design ${design}_reference
write_verilog -noattr $::env(UNIT_DIR)/reference.v
write_json $::env(UNIT_DIR)/reference.json
