yosys -import

set std_libs {}
set macro_libs {}
foreach lib $::env(LIB_FILES) {
  if {[string match *fakeregfile* $lib]} {
    lappend macro_libs $lib
  } else {
    lappend std_libs $lib
  }
}

# every black box has its netlist, and the cells of the whole design
foreach lib $::env(LIB_FILES) {
  read_liberty -lib $lib
}
read_verilog $::env(NETLIST)
hierarchy -check -top $::env(DESIGN)
tee -q -o $::env(REPORT) stat -top $::env(DESIGN)

# The simulation netlist keeps the modules and replaces each cell by the logic of its
# Liberty function. The macros stay black boxes for their own models.
design -reset
read_verilog $::env(NETLIST)
setattr -mod -set keep_hierarchy 1 *
foreach lib $std_libs {
  read_liberty -ignore_miss_func $lib
}
foreach lib $macro_libs {
  read_liberty -lib $lib
}
hierarchy -check -top $::env(DESIGN)
flatten
opt_clean -purge
write_verilog -noattr $::env(SIM_NETLIST)

# the same cell models alone, for the comparison with the PDK's models
design -reset
foreach lib $std_libs {
  read_liberty -ignore_miss_func $lib
}
write_verilog -noattr $::env(CELL_MODELS)
