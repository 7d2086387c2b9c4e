[tasks]
skew

[options]
mode bmc
depth 72

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top mh_align_harness mh_pkg.sv mh_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv mh_ram_1r1w.sv mh_align_data.sv mh_align_sc.sv mh_align_harness.sv
prep -top mh_align_harness
memory_map
opt_clean

[files]
rtl/mh_pkg.sv
rtl/macros/mh_regfile_model.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/mh_ram_1r1w.sv
rtl/mh_align_data.sv
rtl/mh_align_sc.sv
dv/formal/mh_align_harness.sv
