yosys -import

set design $::env(DESIGN)
set unit_path $::env(UNIT_PATH)

set files {}
set list [open $::env(FILE_LIST) r]
foreach line [split [read $list] "\n"] {
  set line [string trim [regsub {//.*} $line ""]]
  if { $line eq "" } { continue }
  if { [file pathtype $line] ne "absolute" } { set line [file join $::env(REPO_DIR) $line] }
  lappend files $line
}
close $list

set slang_args [list -D SYNTHESIS --ignore-assertions --keep-hierarchy]
if { $unit_path eq "" } {
  read_slang {*}$slang_args {*}$files --top $design {*}$::env(TOP_ARGS)
  hierarchy -check -top $design
} else {
  read_slang {*}$slang_args {*}$files --top mh_cpr -G NUM_SC=$::env(NUM_SC)
  hierarchy -check -top mh_cpr

  # the instance module carries the interface widths of this NUM_SC
  set suffix "\$mh_cpr.$unit_path"
  set unit ""
  foreach name [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
    if { [string range $name end-[expr { [string length $suffix] - 1 }] end] eq $suffix } {
      set unit $name
    }
  }
  if { $unit eq "" } {
    error "no module for instance mh_cpr.$unit_path"
  }
  hierarchy -top $unit
  yosys rename $unit $design
  hierarchy -check -top $design
}
write_verilog -noattr $::env(UNIT_DIR)/unit.v

# flat copy under its own name, the reference of the gate-level check
flatten
yosys rename $design ${design}_reference
write_verilog -noattr $::env(UNIT_DIR)/reference.v
write_json $::env(UNIT_DIR)/reference.json
