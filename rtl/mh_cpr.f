rtl/mh_pkg.sv
rtl/mh_phasor_table_pkg.sv
rtl/mh_wavg_table_pkg.sv
rtl/mh_sample_if.sv
rtl/mh_sym_if.sv
rtl/mh_nco_if.sv
rtl/mh_coef_if.sv
rtl/mh_bps_if.sv
rtl/mh_phase_if.sv
rtl/mh_health_if.sv
rtl/mh_cfg_if.sv
rtl/mh_status_if.sv
rtl/mh_adapt_if.sv
rtl/macros/mh_regfile_model.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/mh_ram_1r1w.sv
rtl/mh_phasor.sv
rtl/mh_eq_mult.sv
rtl/mh_eq_sum.sv
rtl/mh_eq_sc.sv
rtl/mh_eq.sv
rtl/mh_eq_adapt_delay.sv
rtl/mh_eq_adapt_error.sv
rtl/mh_eq_adapt_stats.sv
rtl/mh_eq_adapt_control.sv
rtl/mh_eq_adapt_align.sv
rtl/mh_eq_adapt_tap.sv
rtl/mh_eq_adapt_coef.sv
rtl/mh_eq_adapt_degen.sv
rtl/mh_eq_adapt_sc.sv
rtl/mh_eq_adapt.sv
rtl/mh_fo_derotator.sv
rtl/mh_fo_detector.sv
rtl/mh_fo_angle.sv
rtl/mh_fo_loop.sv
rtl/mh_fo.sv
rtl/mh_bps_rotate.sv
rtl/mh_bps_lane.sv
rtl/mh_bps_argmin.sv
rtl/mh_bps_sc.sv
rtl/mh_bps.sv
rtl/mh_align_data.sv
rtl/mh_align_sc.sv
rtl/mh_align.sv
rtl/mh_wavg_recip.sv
rtl/mh_wavg_weights.sv
rtl/mh_wavg_sc.sv
rtl/mh_wavg.sv
rtl/mh_slice_pilot.sv
rtl/mh_slice_sc.sv
rtl/mh_slice.sv
rtl/mh_csr.sv
rtl/mh_cpr.sv
