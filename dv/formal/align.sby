[tasks]
gap
symbol
order

[options]
mode bmc
depth 72

[engines]
abc bmc3

[script]
gap: read_slang -D FORMAL -D FORMAL_ALIGN_GAP --top mh_align_harness mh_pkg.sv mh_ram_1r1w.sv mh_align_data.sv mh_align_sc.sv mh_align_harness.sv
symbol: read_slang -D FORMAL -D FORMAL_ALIGN_SYMBOL --top mh_align_harness mh_pkg.sv mh_ram_1r1w.sv mh_align_data.sv mh_align_sc.sv mh_align_harness.sv
order: read_slang -D FORMAL -D FORMAL_ALIGN_ORDER --top mh_align_harness mh_pkg.sv mh_ram_1r1w.sv mh_align_data.sv mh_align_sc.sv mh_align_harness.sv
prep -top mh_align_harness
memory_map
opt_clean

[files]
rtl/mh_pkg.sv
rtl/mh_ram_1r1w.sv
rtl/mh_align_data.sv
rtl/mh_align_sc.sv
dv/formal/mh_align_harness.sv
