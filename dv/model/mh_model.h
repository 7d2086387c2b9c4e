#ifndef MH_MODEL_H
#define MH_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * mh_model_step consumes input word n and returns output word n - MH_MODEL_LAG
 * (all zero while that is negative), with the loop filter state after the same
 * word. The lag is needed because output word w depends on mh_wavg up to clock
 * w + 28, and mh_wavg in a clock depends on the commits up to that clock, so the
 * testbench compares the returned word with the ports in clock n - MH_MODEL_LAG + 40.
 */
#define MH_MODEL_LAG 28

/* channel model */
void mh_chan_init(int num_sc, int seed);
void mh_chan_set(const char *name, double value);
void mh_chan_set_sc(int sc, const char *name, double value);
void mh_chan_word(int sc, int *valid, int *pilot, int *in_i, int *in_q);
/* whether the last word of mh_chan_word carried noise alone */
int mh_chan_noise_only(int sc);
void mh_chan_taps(int sc, int *coef_re, int *coef_im);
double mh_chan_true_phase(int sc, int pol);

/*
 * Events at a symbol of the subcarrier's own input numbering (sc 0 to 7) or of the
 * common timeline (sc -1): "slip" in quarter turns and "phase_step_rad" for either,
 * "valid" and "noise_only" (0 or 1, at a word) per subcarrier, "phase_ramp_rad" (per
 * symbol) and "freq_offset_hz" for the common timeline. An event takes effect only
 * if it is scheduled at least 8 words ahead of the word that holds it. Over a gap in
 * valid the source pauses, so it sends no pilot strobe and its pilot schedule and
 * sequence wait for the gap to end. With "pilot_runs_on" of mh_chan_set_sc at 1 the
 * source loses the symbols of its gaps instead, and strobes the pilot positions of
 * the gap with valid low. An immediate "valid" of mh_chan_set_sc cannot move the
 * pilots of the few words the channel has already drawn, which then act as lost.
 */
void mh_chan_schedule(int sc, const char *name, int at, double value);

/* channel phase in radians at the center sample of a symbol of the subcarrier, held for 16,000 symbols */
double mh_chan_true_phase_at(int sc, int symbol);

/* transmitted symbol of a subcarrier, polarization and symbol index as levels -3, -1, 1, 3;
   returns 0 when the symbol is no longer (or not yet) held */
int mh_chan_tx_symbol(int sc, int pol, int symbol, int *level_i, int *level_q);

/* fixed-point chain */
void mh_model_init(int num_sc);
void mh_model_shadow_reset(void);
void mh_model_shadow_write(int addr, int data, int strb);
void mh_model_datapath_reset(void);
void mh_model_commit(int word, int load_mask);
void mh_model_step(const int *valid, const int *pilot, const int *in_i, const int *in_q,
                   int *out_valid, int *out_pilot, int *out_i, int *out_q, int *out_hard,
                   int *fo_locked, int *fo_freq);

/* shadow register value as mirrored by the model */
int mh_model_shadow_read(int addr);

/*
 * Value that a read of a status register returns when it completes in the clock of
 * input word `word`: STATUS (FO_LOCK, PHASE_VALID, REFERENCE), FO_FREQ, SC_STATE, SC_SNR,
 * SC_WEIGHT, SC_SLIPS and SC_OFFSET, merged with the adaptation's fields. Returns -1
 * for a register or clock that the model does not predict. At least 64 words of
 * history are held.
 */
int mh_model_read(int addr, int word);

/* number of the next input word */
int mh_model_word(void);

/*
 * Internal values of an input word that the chain has already processed:
 * "y_re", "y_im", "z_re", "z_im" (mh_eq and mh_fo outputs), "nco_phase",
 * "freq" (f used by the word), "included", "sum_re", "sum_im", "residual" (e),
 * "loop_f", "loop_r", "smooth", "locked", "gear" (after the word), and per block
 * "bps_index", "bps_quality", "u". Values of an output word w come from mh_wavg as soon
 * as it has run the clock that holds them: "v", "psi", "anchor", "anchor_sc" (-1 for Psi), "delta", "keep", "common_phase"
 * and the values in use in clock w + 23 ("weight", "weight_raw" with its 4 ramp bits, "common_valid", "reference",
 * "reference_live") from input word w + 23 on; "phase", "position", "boundary", the word's own "skew" and
 * "enable", and the values of clock w + 28 ("failed", "offset", "snr", "state" as 0 TRACKING, 1 RESTORING
 * and 2 FAILED, "settle" and "live") from input word w + 28 on; the
 * mh_slice values "restart", "kc", "sync", "slip" and "slips" with the output word.
 * Returns 0 outside the held range, which ends 1 word (y), 11 words (mh_fo values) and
 * 15 words (blocks) behind the newest input word, and reaches 60 words back.
 */
int mh_model_probe(const char *name, int word, int sc, int pol, int lane);

/* bulk form of the probes "phase" (sc * 4 + lane) and "kc" (sc * 2 + pol) of an output word, for long runs */
void mh_model_output_state(int word, int *phase, int *kc);

/*
 * Experimental overrides for accuracy studies: the detector shifts ("fd_sym_shift",
 * "fd_diff_shift", "fd_sq_shift", "fd_quad_shift"), "fd_round" (0 floors in place of
 * rounding) and "fo_clear_r" (0 keeps R in the word in which lock sets, in both chains).
 * Returns the old value, or -1 for an unknown name. A negative value only reads. The
 * defaults are the specified behaviour.
 */
int mh_model_option(const char *name, int value);

/* per-unit fixed-point functions */
int mh_model_phasor_entry(int r);
void mh_model_phasor(int phase, int *c, int *s);
void mh_model_derotate(int re, int im, int phase, int *out_re, int *out_im);
int mh_model_cordic(int x, int y);
int mh_model_fd_quantize(int v);
void mh_model_fd_term(int q_re, int q_im, int prev_re, int prev_im, int *t_re, int *t_im);
int mh_model_bps_distance(int b, int x_re, int x_im, int y_re, int y_im);
void mh_model_bps_window(const int *half_sums, int *index, int *quality); /* [16 half blocks][16 phases] */
int mh_model_unwrap(int u, int index);
void mh_model_slice_decide(int re, int im, int soft_scale, int *soft_re, int *soft_im, int *hard);
void mh_model_slice_symbol(int re, int im, int phase, int soft_scale, int *soft_re, int *soft_im, int *hard);

/*
 * mh_slice alone, one word per call, results of the word given, with the word's pilot
 * qualifier as mh_wavg sends it. The live array of the unit testbench is not used. sync
 * is the declared sync, and the slip pulse counts failed checks of confirmed syncs.
 * Arrays are indexed sc * 8 + pol * 4 + lane for symbols (12-bit z) and outputs,
 * sc * 4 + lane for phases, sc * 2 + pol for kc and sync, and by sc for the rest. In
 * the RTL the outputs reach the ports 15 clocks after the word enters mh_slice, and kc,
 * sync and the slip pulse are new 4 clocks after it.
 */
void mh_unit_slice_init(int num_sc);
void mh_unit_slice_step(const int *lane_valid, const int *lane_pilot, const int *restart, const int *qualified,
                        const int *live, const int *sym_re, const int *sym_im, const int *phase, const int *soft_scale,
                        int sync_count, int loss_count, int *out_i, int *out_q, int *out_hard, int *kc, int *sync,
                        int *slip);

/*
 * mh_align and mh_wavg alone. Call n gives the phase-search block of word n (valid,
 * index, quality) with the pilot strobes of its data word, and the lock flag, acquiring
 * levels and restore pulses that mh_wavg sees in clock n + 21. It returns the mh_wavg
 * output of word n - 7 (lane valid, phase sc * 4 + lane, pilot, restart), which is at
 * the mh_slice input in clock n + 22, and the status as mh_wavg holds it in clock
 * n + 22. Configuration comes from the shadow registers (mh_model_shadow_write) at
 * init and at each commit word.
 */
void mh_unit_wavg_init(int num_sc);
void mh_unit_wavg_commit(int word);
void mh_unit_wavg_step(const int *valid, const int *index, const int *quality, const int *pilot, int locked,
                       const int *acquiring, const int *restore, int *lane_valid, int *phase, int *lane_pilot,
                       int *restart, int *weight, int *failed, int *offset, int *snr, int *reference,
                       int *phase_valid);

/* mh_wavg arithmetic: y and z of the reciprocal unit, and raw weights and the new vector of one boundary */
void mh_model_wavg_reciprocal(int x, int *y, int *z);
void mh_model_wavg_weights(int num_sc, const int *variance, const int *active, int reference, int *raw,
                           int *weight);

/* double-precision chain, same input and output shape as mh_model_step and the same lag */
void mh_double_init(int num_sc);
void mh_double_step(const int *valid, const int *pilot, const int *in_i, const int *in_q,
                    int *out_valid, int *out_pilot, int *out_i, int *out_q, int *out_hard,
                    int *fo_locked, double *fo_freq);

/*
 * Error counting against the transmitted symbols. Output word w of a
 * subcarrier with skew d holds symbols 4w + lane - d. Within every interval of
 * 64 symbols the errors are counted for each of the four quadrant rotations of
 * the transmitted constellation and the best rotation is taken, unless the score
 * is absolute.
 */
void mh_score_reset(int id);
void mh_score_absolute(int id, int absolute); /* after mh_score_reset: no rotation is forgiven */
void mh_score_word(int id, int word, const int *skew, const int *out_valid, const int *out_hard);
void mh_score_result(int id, int sc, double *symbols, double *symbol_errors, double *bit_errors);

#ifdef __cplusplus
}
#endif

#endif
