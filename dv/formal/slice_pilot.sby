[tasks]
residual
slip
hold
sequence
drop
exit
keep
report

[options]
mode prove

[engines]
abc pdr

[script]
residual: read_slang -D FORMAL -D FORMAL_PILOT_RESIDUAL --top mh_slice_pilot_harness mh_pkg.sv mh_slice_pilot.sv mh_slice_pilot_formal.sv mh_slice_pilot_harness.sv
slip: read_slang -D FORMAL -D FORMAL_PILOT_SLIP --top mh_slice_pilot_harness mh_pkg.sv mh_slice_pilot.sv mh_slice_pilot_formal.sv mh_slice_pilot_harness.sv
hold: read_slang -D FORMAL -D FORMAL_PILOT_HOLD --top mh_slice_pilot_harness mh_pkg.sv mh_slice_pilot.sv mh_slice_pilot_formal.sv mh_slice_pilot_harness.sv
sequence: read_slang -D FORMAL -D FORMAL_PILOT_SEQUENCE --top mh_slice_pilot_harness mh_pkg.sv mh_slice_pilot.sv mh_slice_pilot_formal.sv mh_slice_pilot_harness.sv
drop: read_slang -D FORMAL -D FORMAL_PILOT_DROP --top mh_slice_pilot_harness mh_pkg.sv mh_slice_pilot.sv mh_slice_pilot_formal.sv mh_slice_pilot_harness.sv
exit: read_slang -D FORMAL -D FORMAL_PILOT_EXIT --top mh_slice_pilot_harness mh_pkg.sv mh_slice_pilot.sv mh_slice_pilot_formal.sv mh_slice_pilot_harness.sv
keep: read_slang -D FORMAL -D FORMAL_PILOT_KEEP --top mh_slice_pilot_harness mh_pkg.sv mh_slice_pilot.sv mh_slice_pilot_formal.sv mh_slice_pilot_harness.sv
report: read_slang -D FORMAL -D FORMAL_PILOT_REPORT --top mh_slice_pilot_harness mh_pkg.sv mh_slice_pilot.sv mh_slice_pilot_formal.sv mh_slice_pilot_harness.sv
prep -top mh_slice_pilot_harness

[files]
rtl/mh_pkg.sv
rtl/mh_slice_pilot.sv
rtl/checkers/mh_slice_pilot_formal.sv
dv/formal/mh_slice_pilot_harness.sv
