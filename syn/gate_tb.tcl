package require json

lassign $argv json_file design tb_file reset_cycles check_cycles memory_outputs

set file [open $json_file r]
set netlist [json::json2dict [read $file]]
close $file
set ports [dict get $netlist modules ${design}_reference ports]

proc identifier { name } {
  if { [regexp {^[A-Za-z_][A-Za-z0-9_]*$} $name] } { return $name }
  return "\\$name "
}

set inputs {}
set resets {}
set outputs {}
set index 0
dict for {name port} $ports {
  set width [llength [dict get $port bits]]
  set direction [dict get $port direction]
  if { $name eq "clk" } { continue }
  if { $direction eq "input" } {
    if { $name in {rst_n presetn} } {
      lappend resets [list $name $width reset_$index]
    } else {
      lappend inputs [list $name $width in_$index]
    }
  } elseif { $direction eq "output" } {
    lappend outputs [list $name $width out_$index]
  } else {
    error "port $name is $direction"
  }
  incr index
}
foreach name $memory_outputs {
  if { [lsearch -index 0 $outputs $name] < 0 } {
    error "$design has no output $name"
  }
}
if { [llength $outputs] == 0 } {
  error "$design has no outputs"
}

set out [open $tb_file w]
puts $out "`timescale 1ns / 1ps"
puts $out "module gate_tb;"
puts $out "  reg clk = 1'b0;"
foreach port [concat $inputs $resets] {
  lassign $port name width signal
  puts $out "  reg \[$width-1:0\] $signal;"
}
foreach port $outputs {
  lassign $port name width signal
  puts $out "  wire \[$width-1:0\] gate_$signal;"
  puts $out "  wire \[$width-1:0\] reference_$signal;"
}
puts $out "  integer cycle;"
puts $out "  integer bit_index;"
puts $out "  integer mismatches = 0;"
puts $out "  integer unknowns = 0;"
puts $out ""
puts $out "  always #1 clk = ~clk;"
puts $out ""

foreach instance {gate reference} {
  set module [expr { $instance eq "gate" ? $design : "${design}_reference" }]
  set connections [list "    .clk(clk)"]
  foreach port [concat $inputs $resets] {
    lassign $port name width signal
    lappend connections "    .[identifier $name]($signal)"
  }
  foreach port $outputs {
    lassign $port name width signal
    lappend connections "    .[identifier $name](${instance}_$signal)"
  }
  puts $out "  $module u_$instance ("
  puts $out "[join $connections ",\n"]"
  puts $out "  );"
  puts $out ""
}

puts $out "  task automatic drive_inputs;"
puts $out "    begin"
foreach port $inputs {
  lassign $port name width signal
  puts $out "      for (bit_index = 0; bit_index < $width; bit_index = bit_index + 1)"
  puts $out "        $signal\[bit_index\] = \$urandom & 1;"
}
puts $out "    end"
puts $out "  endtask"
puts $out ""

# Every output must be known and equal to the reference once reset is left.
# An output read from a memory without reset is compared bit for bit, x
# included, but may stay x until the word behind it is written.
puts $out "  task automatic compare_outputs;"
puts $out "    begin"
foreach port $outputs {
  lassign $port name width signal
  if { $name ni $memory_outputs } {
    puts $out "      if (^gate_$signal === 1'bx) begin"
    puts $out "        unknowns = unknowns + 1;"
    puts $out "        if (unknowns <= 10) \$display(\"cycle %0d: $name unknown %b\", cycle, gate_$signal);"
    puts $out "      end"
  }
  puts $out "      if (gate_$signal !== reference_$signal) begin"
  puts $out "        mismatches = mismatches + 1;"
  puts $out "        if (mismatches <= 10) \$display(\"cycle %0d: $name gate %h reference %h\", cycle, gate_$signal, reference_$signal);"
  puts $out "      end"
}
puts $out "    end"
puts $out "  endtask"
puts $out ""

puts $out "  initial begin"
foreach port $resets {
  lassign $port name width signal
  puts $out "    $signal = '0;"
}
puts $out "    for (cycle = 0; cycle < $reset_cycles; cycle = cycle + 1) begin"
puts $out "      drive_inputs;"
puts $out "      @(negedge clk);"
puts $out "    end"
foreach port $resets {
  lassign $port name width signal
  puts $out "    $signal = '1;"
}
puts $out "    for (cycle = 0; cycle < $check_cycles; cycle = cycle + 1) begin"
puts $out "      drive_inputs;"
puts $out "      @(negedge clk);"
puts $out "      compare_outputs;"
puts $out "    end"
# a memory output must be known by the end, when random writes have filled the memory
foreach port $outputs {
  lassign $port name width signal
  if { $name in $memory_outputs } {
    puts $out "    if (^gate_$signal === 1'bx) begin"
    puts $out "      unknowns = unknowns + 1;"
    puts $out "      \$display(\"last cycle: $name unknown %b\", gate_$signal);"
    puts $out "    end"
  }
}
puts $out "    if (mismatches == 0 && unknowns == 0)"
puts $out "      \$display(\"gate check: pass, $check_cycles cycles\");"
puts $out "    else"
puts $out "      \$display(\"gate check: FAIL, %0d mismatches, %0d unknown outputs\", mismatches, unknowns);"
puts $out "    \$finish;"
puts $out "  end"
puts $out ""
puts $out "endmodule"
close $out
