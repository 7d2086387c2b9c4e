[tasks]
lanes
allowed
start

[options]
mode prove

[engines]
# signal correspondence merges the registers of the checker with those of the data path first
abc scorr; pdr

[script]
# latency.f reads as black boxes the units whose outputs reach neither the lane flags nor the
# marker and skew state, and the two tasks that check empty lanes leave the RAM read data free
lanes: read_slang -D FORMAL_LATENCY_LANES -f latency.f
allowed: read_slang -D FORMAL_LATENCY_ALLOWED --blackboxed-module mh_ram_1r1w -f latency.f
start: read_slang -D FORMAL_LATENCY_START --blackboxed-module mh_ram_1r1w -f latency.f
prep -top mh_cpr_harness
cutpoint -blackbox
# the skew delay and the checker start at zero, so that the history of the checker starts equal
# to the banks
lanes: memory_map
lanes: opt_clean
lanes: setundef -zero -init w:u_cpr.u_align.*.u_data.* w:u_cpr.u_mh_cpr_latency_formal.*

[file latency.f]
-D FORMAL
-G NUM_SC=1
--top mh_cpr_harness
--blackboxed-module mh_eq_mult
--blackboxed-module mh_eq_sum
--blackboxed-module mh_eq_adapt_sc
--blackboxed-module mh_eq_adapt_degen
--blackboxed-module mh_fo_derotator
--blackboxed-module mh_fo_detector
--blackboxed-module mh_fo_angle
--blackboxed-module mh_fo_loop
--blackboxed-module mh_phasor
--blackboxed-module mh_bps_rotate
--blackboxed-module mh_bps_lane
--blackboxed-module mh_bps_argmin
--blackboxed-module mh_wavg_weights
--blackboxed-module mh_slice_pilot
mh_pkg.sv
mh_phasor_table_pkg.sv
mh_wavg_table_pkg.sv
mh_sample_if.sv
mh_sym_if.sv
mh_nco_if.sv
mh_coef_if.sv
mh_bps_if.sv
mh_phase_if.sv
mh_health_if.sv
mh_cfg_if.sv
mh_status_if.sv
mh_adapt_if.sv
mh_regfile_model.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
mh_ram_1r1w.sv
mh_phasor.sv
mh_eq_mult.sv
mh_eq_sum.sv
mh_eq_sc.sv
mh_eq.sv
mh_eq_adapt_delay.sv
mh_eq_adapt_error.sv
mh_eq_adapt_stats.sv
mh_eq_adapt_control.sv
mh_eq_adapt_align.sv
mh_eq_adapt_tap.sv
mh_eq_adapt_coef.sv
mh_eq_adapt_degen.sv
mh_eq_adapt_sc.sv
mh_eq_adapt.sv
mh_fo_derotator.sv
mh_fo_detector.sv
mh_fo_angle.sv
mh_fo_loop.sv
mh_fo.sv
mh_bps_rotate.sv
mh_bps_lane.sv
mh_bps_argmin.sv
mh_bps_sc.sv
mh_bps.sv
mh_align_data.sv
mh_align_sc.sv
mh_align.sv
mh_wavg_recip.sv
mh_wavg_weights.sv
mh_wavg_sc.sv
mh_wavg.sv
mh_slice_pilot.sv
mh_slice_sc.sv
mh_slice.sv
mh_csr.sv
mh_cpr.sv
mh_cpr_latency_formal.sv
mh_cpr_harness.sv

[files]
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
rtl/checkers/mh_cpr_latency_formal.sv
dv/formal/mh_cpr_harness.sv
