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
  int pref_ref;
  int outlier_phase, min_valid, track_shift, outlier_quality;
  int var_threshold, fail_count, restore_count;
  int sync_count, loss_count;
  int coef_re[MH_NUM_SC][MH_NUM_COEF];
  int coef_im[MH_NUM_SC][MH_NUM_COEF];
} mh_cfg_t;

typedef struct {
  int sync;
  int kc;
  uint32_t s;
  int fill;
  uint32_t history[4];
  int hits[4];
  int fails;
} mh_pilot_t;

int mh_pilot_quadrant(int re, int im);
void mh_pilot_reset(mh_pilot_t *p);
void mh_pilot_restart(mh_pilot_t *p);
int mh_pilot_check(mh_pilot_t *p, int g, int sync_count, int loss_count);
void mh_pilot_correct(int re, int im, int kc, int *out_re, int *out_im);

/* one output word of one subcarrier, symbols and outputs indexed pol * 4 + lane; returns the slip pulse */
int mh_slice_sc(mh_pilot_t *pol_state, int restart, int lane_valid, int lane_pilot, const int *sym_re,
                const int *sym_im, const int *phase, int soft_scale, int sync_count, int loss_count, int *out_i,
                int *out_q, int *out_hard);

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

/* output word of a slot that carries no symbol yet */
static inline void mh_clear_outputs(int *out_valid, int *out_pilot, int *out_i, int *out_q, int *out_hard)
{
  memset(out_valid, 0, MH_NUM_SC * sizeof(int));
  memset(out_pilot, 0, MH_NUM_SC * sizeof(int));
  memset(out_i, 0, 64 * sizeof(int));
  memset(out_q, 0, 64 * sizeof(int));
  memset(out_hard, 0, 64 * sizeof(int));
}

#endif
