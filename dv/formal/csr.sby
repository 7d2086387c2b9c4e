[tasks]
idle
wait
marker

[options]
mode prove

[engines]
abc pdr

[script]
idle: read_slang -D FORMAL -D FORMAL_CSR_IDLE -G NUM_SC=1 --top mh_csr_harness mh_pkg.sv mh_cfg_if.sv mh_status_if.sv mh_csr.sv mh_csr_formal.sv mh_csr_harness.sv
wait: read_slang -D FORMAL -D FORMAL_CSR_WAIT -G NUM_SC=1 --top mh_csr_harness mh_pkg.sv mh_cfg_if.sv mh_status_if.sv mh_csr.sv mh_csr_formal.sv mh_csr_harness.sv
marker: read_slang -D FORMAL -D FORMAL_CSR_MARKER -G NUM_SC=1 --top mh_csr_harness mh_pkg.sv mh_cfg_if.sv mh_status_if.sv mh_csr.sv mh_csr_formal.sv mh_csr_harness.sv
prep -top mh_csr_harness
setundef -undriven -anyseq

[files]
rtl/mh_pkg.sv
rtl/mh_cfg_if.sv
rtl/mh_status_if.sv
rtl/mh_csr.sv
rtl/checkers/mh_csr_formal.sv
dv/formal/mh_csr_harness.sv
