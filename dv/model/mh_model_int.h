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
  int coef_re[MH_NUM_SC][MH_NUM_COEF];
  int coef_im[MH_NUM_SC][MH_NUM_COEF];
} mh_cfg_t;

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

#include "mh_adapt.h"

#endif
