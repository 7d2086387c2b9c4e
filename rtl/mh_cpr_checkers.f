rtl/checkers/mh_ram_checker.sv
rtl/checkers/mh_eq_checker.sv
rtl/checkers/mh_eq_adapt_checker.sv
rtl/checkers/mh_eq_adapt_tap_checker.sv
rtl/checkers/mh_fo_checker.sv
rtl/checkers/mh_bps_checker.sv
rtl/checkers/mh_align_checker.sv
rtl/checkers/mh_wavg_checker.sv
rtl/checkers/mh_wavg_sc_checker.sv
rtl/checkers/mh_slice_checker.sv
rtl/checkers/mh_slice_pilot_checker.sv
rtl/checkers/mh_csr_checker.sv
rtl/checkers/mh_cpr_checker.sv
rtl/checkers/mh_wavg_weights_formal.sv
rtl/checkers/mh_csr_formal.sv
rtl/checkers/mh_slice_pilot_formal.sv
rtl/checkers/mh_wavg_interval_formal.sv
rtl/checkers/mh_wavg_anchor_formal.sv
rtl/checkers/mh_cpr_latency_formal.sv
