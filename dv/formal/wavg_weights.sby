[tasks]
sum
zero

[options]
mode bmc
depth 52

[engines]
smtbmc yices

[script]
sum: read_slang -D FORMAL -D FORMAL_WEIGHT_SUM -G NUM_SC=2 --top mh_wavg_weights_harness mh_pkg.sv mh_wavg_table_pkg.sv mh_wavg_recip.sv mh_wavg_weights.sv mh_wavg_weights_formal.sv mh_wavg_weights_harness.sv
zero: read_slang -D FORMAL -D FORMAL_WEIGHT_ZERO -G NUM_SC=2 --top mh_wavg_weights_harness mh_pkg.sv mh_wavg_table_pkg.sv mh_wavg_recip.sv mh_wavg_weights.sv mh_wavg_weights_formal.sv mh_wavg_weights_harness.sv
prep -top mh_wavg_weights_harness

[files]
rtl/mh_pkg.sv
rtl/mh_wavg_table_pkg.sv
rtl/mh_wavg_recip.sv
rtl/mh_wavg_weights.sv
rtl/checkers/mh_wavg_weights_formal.sv
dv/formal/mh_wavg_weights_harness.sv
