#ifndef MH_MODEL_INT_H
#define MH_MODEL_INT_H

#include <stdint.h>
#include <string.h>

#define MH_NUM_SC 8
#define MH_NUM_POL 2
#define MH_NUM_LANES 4
#define MH_SAMPLES 8
#define MH_NUM_TAPS 7
#define MH_NUM_ROWS 4
#define MH_NUM_COEF (MH_NUM_ROWS * MH_NUM_TAPS)
#define MH_NUM_PHASES 16

typedef struct {
  int enable[MH_NUM_SC];
  int skew[MH_NUM_SC];
  int soft_scale[MH_NUM_SC];
  int adapt_mode[MH_NUM_SC];
  int acq_kp, acq_ki, trk_kp, trk_ki;
  int lock_band, lock_count;
  int mu_cma, mu_dd, leak_shift;
  int cma_radius, cma_threshold, cma_intervals, degen_threshold;
  int pref_ref;
  int outlier_phase, min_valid, track_shift, outlier_quality;
  int var_threshold, fail_count, restore_count;
  int sync_count, loss_count;
  int coef_re[MH_NUM_SC][MH_NUM_COEF];
  int coef_im[MH_NUM_SC][MH_NUM_COEF];
} mh_cfg_t;

/* pilot state of one polarization */
typedef struct {
  int sync;
  int kc;
  uint32_t s;
  int fill;
  uint32_t history[4];
  int hits[4];
  int fails;
  int failure;
  int recovery;
  int confirm;
} mh_pilot_t;

int mh_pilot_quadrant(int re, int im);
void mh_pilot_reset(mh_pilot_t *p);
void mh_pilot_restart(mh_pilot_t *p);
/* sync as SYNC_X and SYNC_Y report it, confirmed syncs only */
int mh_pilot_reported(const mh_pilot_t *p);
/* checked pilot of quadrant g, returns 1 when a confirmed sync fails its check */
int mh_pilot_check(mh_pilot_t *p, int g, int sync_count, int loss_count);
/* pilot strobe on a lane that is not valid at the output */
void mh_pilot_skip(mh_pilot_t *p);
/* pilot of a word without the qualifier of mh_wavg, out of sync */
void mh_pilot_drop(mh_pilot_t *p);
void mh_pilot_correct(int re, int im, int kc, int *out_re, int *out_im);

/* one output word of one subcarrier, symbols and outputs indexed pol * 4 + lane; returns the slip pulse */
int mh_slice_sc(mh_pilot_t *pol_state, int restart, int qualified, int lane_valid, int lane_pilot, const int *sym_re,
                const int *sym_im, const int *phase, int soft_scale, int sync_count, int loss_count, int *out_i,
                int *out_q, int *out_hard);

typedef struct {
  int active;
  int word;
  int d_old;
  int d_new;
} skew_restart_t;

#define MH_WAVG_RING 128

/* an mh_align output word as it passes mh_wavg */
typedef struct {
  mh_cfg_t cfg;
  int commit;
  int lane_valid[MH_NUM_SC];
  int pilot[MH_NUM_SC];
  int restart[MH_NUM_SC];
  int quiet[MH_NUM_SC]; /* restart flag that set no request */
  int qualified[MH_NUM_SC];
  int u[MH_NUM_SC][MH_NUM_LANES];
  int quality[MH_NUM_SC][MH_NUM_LANES];

  int v[MH_NUM_SC][MH_NUM_LANES];
  int psi;
  int anchor[MH_NUM_LANES];
  int anchor_sc[MH_NUM_LANES]; /* subcarrier that anchors the lane, -1 for Psi */
  int ref_ready[MH_NUM_LANES];  /* the reference could anchor the lane but for its exclusion */
  int usable[MH_NUM_SC][MH_NUM_LANES];
  int ok[MH_NUM_SC][MH_NUM_LANES];
  int keep[MH_NUM_SC][MH_NUM_LANES];
  int delta[MH_NUM_SC][MH_NUM_LANES];
  int phi[MH_NUM_LANES];
  int phase[MH_NUM_SC][MH_NUM_LANES];
  int position;
  int boundary;
} mh_wavg_word_t;

typedef struct {
  int in_use;
  int clock;
  int count[MH_NUM_SC];
  int quality_sum[MH_NUM_SC];
  int deviation_sum[MH_NUM_SC];
  int base[MH_NUM_SC];
  int variance[MH_NUM_SC];
  int mean[MH_NUM_SC];
  int restored[MH_NUM_SC], tracked[MH_NUM_SC], live[MH_NUM_SC], healthy[MH_NUM_SC], active[MH_NUM_SC];
  int refined[MH_NUM_SC];
  int settled[MH_NUM_SC], settle_before[MH_NUM_SC];
  int unjudged[MH_NUM_SC];
  int reference_before;
  int raw[MH_NUM_SC];
  int weight[MH_NUM_SC];
} mh_wavg_boundary_t;

typedef struct {
  int weight[MH_NUM_SC];
  int weight_raw[MH_NUM_SC];
  int offset[MH_NUM_SC];
  int snr[MH_NUM_SC];
  int failed[MH_NUM_SC];
  int state[MH_NUM_SC];
  int settle[MH_NUM_SC];
  int live[MH_NUM_SC];
  int phase_valid;
  int reference;
  int ref_live;
} mh_wavg_status_t;

/* inputs of mh_wavg that come from other units, by clock */
typedef struct {
  void *context;
  int (*locked)(void *context, int clock);
  int (*acquiring)(void *context, int clock, int sc);
  int (*restore)(void *context, int clock, int sc);
  void (*failed)(void *context, int clock, int sc, int failed);
  int (*skew)(void *context, int clock, int sc); /* skew of the active configuration in a clock */
} mh_wavg_io_t;

typedef struct {
  int num_sc;
  int clock;
  mh_wavg_word_t words[MH_WAVG_RING];

  int offset[MH_NUM_SC];
  int64_t weight[MH_NUM_SC];
  int64_t ramp_step[MH_NUM_SC];
  int ramp_left;
  int reference, ref_live;
  int state[MH_NUM_SC], fail_count[MH_NUM_SC], restore_count[MH_NUM_SC];
  int live[MH_NUM_SC], noisy[MH_NUM_SC], noisy_set[MH_NUM_SC], noisy_clear[MH_NUM_SC];
  int noisy_clock[MH_NUM_SC], high[MH_NUM_SC], settled[MH_NUM_SC];
  int restore_pending[MH_NUM_SC], restore_wait[MH_NUM_SC];
  int settle[MH_NUM_SC]; /* settle count, fresh while not zero */
  int unjudged_windows[MH_NUM_SC];
  int quiet_restart; /* subcarrier whose restart flags set no request after a mass skew change, or -1 */
  int settle_end[MH_NUM_SC];
  int snr[MH_NUM_SC];

  int position, rephased;
  int count[MH_NUM_SC], quality_sum[MH_NUM_SC], deviation_sum[MH_NUM_SC], base[MH_NUM_SC];
  mh_wavg_boundary_t boundaries[4];
  int next_boundary;

  int failed_at[MH_WAVG_RING];
  mh_wavg_status_t status_now;
  mh_wavg_status_t status[MH_WAVG_RING];
} mh_wavg_t;

void mh_wavg_reset(mh_wavg_t *a, int num_sc);
mh_wavg_word_t *mh_wavg_word(mh_wavg_t *a, int n);
void mh_wavg_run(mh_wavg_t *a, int last_clock, const mh_wavg_io_t *io);
void mh_wavg_snapshot(const mh_wavg_t *a, mh_wavg_status_t *s);
int mh_wavg_failed(const mh_wavg_t *a, int clock);
const mh_wavg_status_t *mh_wavg_status(const mh_wavg_t *a, int clock);
void mh_wavg_reciprocal(uint32_t x, uint32_t *y, int *z);
int mh_wavg_reciprocal_entry(int i);

/* double-precision mh_wavg: phases in 4096ths of a turn, weights as fractions of one */
typedef struct {
  mh_cfg_t cfg;
  int lane_valid[MH_NUM_SC];
  int pilot[MH_NUM_SC];
  int qualified[MH_NUM_SC];
  double u[MH_NUM_SC][MH_NUM_LANES];
  double quality[MH_NUM_SC][MH_NUM_LANES];
  double v[MH_NUM_SC][MH_NUM_LANES];
  double psi;
  double anchor[MH_NUM_LANES];
  int anchor_sc[MH_NUM_LANES];
  int usable[MH_NUM_SC][MH_NUM_LANES];
  int ok[MH_NUM_SC][MH_NUM_LANES];
  int keep[MH_NUM_SC][MH_NUM_LANES];
  double delta[MH_NUM_SC][MH_NUM_LANES];
  double phi[MH_NUM_LANES];
  double phase[MH_NUM_SC][MH_NUM_LANES];
} mh_dwavg_word_t;

typedef struct {
  int in_use;
  int clock;
  int count[MH_NUM_SC];
  double quality_sum[MH_NUM_SC], deviation_sum[MH_NUM_SC], base[MH_NUM_SC];
  double variance[MH_NUM_SC], mean[MH_NUM_SC];
  int restored[MH_NUM_SC], tracked[MH_NUM_SC], live[MH_NUM_SC], healthy[MH_NUM_SC], active[MH_NUM_SC];
  int refined[MH_NUM_SC];
  int settled[MH_NUM_SC], settle_before[MH_NUM_SC];
  int reference_before;
  double weight[MH_NUM_SC];
} mh_dwavg_boundary_t;

typedef struct {
  int num_sc;
  int clock;
  mh_dwavg_word_t words[MH_WAVG_RING];
  double offset[MH_NUM_SC];
  double weight[MH_NUM_SC], ramp_step[MH_NUM_SC], ramp_target[MH_NUM_SC];
  int ramp_left;
  int reference, ref_live;
  int state[MH_NUM_SC], fail_count[MH_NUM_SC], restore_count[MH_NUM_SC], restore_pending[MH_NUM_SC];
  int live[MH_NUM_SC], restore_wait[MH_NUM_SC], settle[MH_NUM_SC];
  int noisy[MH_NUM_SC], noisy_set[MH_NUM_SC], noisy_clear[MH_NUM_SC];
  int noisy_clock[MH_NUM_SC], high[MH_NUM_SC], settled[MH_NUM_SC];
  int settle_end[MH_NUM_SC];
  int position, rephased;
  int count[MH_NUM_SC];
  double quality_sum[MH_NUM_SC], deviation_sum[MH_NUM_SC], base[MH_NUM_SC];
  mh_dwavg_boundary_t boundaries[4];
  int next_boundary;
  int failed_at[MH_WAVG_RING];
} mh_dwavg_t;

void mh_dwavg_reset(mh_dwavg_t *a, int num_sc);
mh_dwavg_word_t *mh_dwavg_word(mh_dwavg_t *a, int n);
void mh_dwavg_run(mh_dwavg_t *a, int last_clock, const mh_wavg_io_t *io);
int mh_dwavg_failed(const mh_dwavg_t *a, int clock);

void mh_chain_count_clear(int mask);

void mh_regs_init(int num_sc);
void mh_regs_decode(mh_cfg_t *cfg);
int mh_regs_num_sc(void);

static inline int64_t mh_asr(int64_t v, int s) { return v >> s; }
static inline int64_t mh_round(int64_t v, int s) { return s > 0 ? (v + ((int64_t)1 << (s - 1))) >> s : v; }
static inline int64_t mh_sat(int64_t v, int bits)
{
  int64_t hi = ((int64_t)1 << (bits - 1)) - 1;
  int64_t lo = -((int64_t)1 << (bits - 1));
  return v > hi ? hi : (v < lo ? lo : v);
}
static inline int64_t mh_mod(int64_t v, int64_t m) { int64_t r = v % m; return r < 0 ? r + m : r; }
static inline int mh_sext(uint32_t v, int bits) { return (int)((int32_t)(v << (32 - bits)) >> (32 - bits)); }

/* reference choice of mh_wavg: the preferred subcarrier while settled, else the lowest settled, else
   the live reference kept, then the preferred and the lowest among healthy and among live
   subcarriers; -1 when none is live */
static inline int mh_pick_reference(int pref, int num_sc, int current, int current_live, const int *settled,
                                    const int *healthy, const int *live)
{
  if (pref < num_sc && settled[pref])
    return pref;
  for (int sc = 0; sc < num_sc; sc++)
    if (settled[sc])
      return sc;
  if (current_live && current < num_sc && live[current])
    return current;
  if (pref < num_sc && healthy[pref])
    return pref;
  for (int sc = 0; sc < num_sc; sc++)
    if (healthy[sc])
      return sc;
  if (pref < num_sc && live[pref])
    return pref;
  for (int sc = 0; sc < num_sc; sc++)
    if (live[sc])
      return sc;
  return -1;
}

/* output word of a slot that carries no symbol yet */
static inline void mh_clear_outputs(int *out_valid, int *out_pilot, int *out_i, int *out_q, int *out_hard)
{
  memset(out_valid, 0, MH_NUM_SC * sizeof(int));
  memset(out_pilot, 0, MH_NUM_SC * sizeof(int));
  memset(out_i, 0, 64 * sizeof(int));
  memset(out_q, 0, 64 * sizeof(int));
  memset(out_hard, 0, 64 * sizeof(int));
}

#include "mh_adapt.h"

#endif
