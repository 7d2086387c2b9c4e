[tasks]
interval
anchor

[options]
mode prove

[engines]
abc pdr

[script]
interval: read_slang -D FORMAL -D FORMAL_WAVG_INTERVAL -G NUM_SC=2 --top mh_wavg_harness mh_pkg.sv mh_wavg_table_pkg.sv mh_phase_if.sv mh_cfg_if.sv mh_adapt_if.sv mh_health_if.sv mh_status_if.sv mh_wavg_recip.sv mh_wavg_weights.sv mh_wavg_sc.sv mh_wavg.sv mh_wavg_interval_formal.sv mh_wavg_harness.sv
anchor: read_slang -D FORMAL -D FORMAL_WAVG_ANCHOR -G NUM_SC=2 --top mh_wavg_harness mh_pkg.sv mh_wavg_table_pkg.sv mh_phase_if.sv mh_cfg_if.sv mh_adapt_if.sv mh_health_if.sv mh_status_if.sv mh_wavg_recip.sv mh_wavg_weights.sv mh_wavg_sc.sv mh_wavg.sv mh_wavg_anchor_formal.sv mh_wavg_harness.sv
prep -top mh_wavg_harness
# The reference and its live flag are left free, which covers every choice of the health logic.
cutpoint mh_wavg_harness/w:u_wavg.reference mh_wavg_harness/w:u_wavg.reference_live
setundef -undriven -anyseq
opt_clean

[files]
rtl/mh_pkg.sv
rtl/mh_wavg_table_pkg.sv
rtl/mh_phase_if.sv
rtl/mh_cfg_if.sv
rtl/mh_adapt_if.sv
rtl/mh_health_if.sv
rtl/mh_status_if.sv
rtl/mh_wavg_recip.sv
rtl/mh_wavg_weights.sv
rtl/mh_wavg_sc.sv
rtl/mh_wavg.sv
rtl/checkers/mh_wavg_interval_formal.sv
rtl/checkers/mh_wavg_anchor_formal.sv
dv/formal/mh_wavg_harness.sv
