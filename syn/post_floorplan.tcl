# placement buffers the reset nets, so they are timed from here on and the
# written floorplan constraints no longer carry the reset exception
set reset_ports [get_ports -quiet {rst_n presetn}]
if { [llength $reset_ports] > 0 } {
  unset_path_exceptions -from $reset_ports
}
