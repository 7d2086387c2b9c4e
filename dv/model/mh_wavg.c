#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"

#define RESTORE_WAIT 31

enum { TRACKING, RESTORING, FAILED };

static const int count_reciprocal[17] = {0,    65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192,
                                         7282, 6554,  5958,  5461,  5041,  4681,  4369,  4096};
static int reciprocal_table[32];

static mh_wavg_word_t *word_at(mh_wavg_t *a, int n) { return &a->words[mh_mod(n, MH_WAVG_RING)]; }

static int wrap_quarter(int v) { return (int)mh_mod(v + 512, 1024) - 512; }

static int leading_zeros(uint32_t x)
{
  int z = 0;
  while (z < 32 && !(x & 0x80000000u)) {
    x <<= 1;
    z++;
  }
  return z;
}

static void table_build(void)
{
  for (int i = 0; i < 32; i++)
    reciprocal_table[i] = (int)(((1u << 23) / (2u * i + 65u) + 1u) >> 1);
}

void mh_wavg_reciprocal(uint32_t x, uint32_t *y, int *z)
{
  uint32_t m;
  uint64_t y0, e;

  if (!reciprocal_table[0])
    table_build();
  *z = leading_zeros(x);
  m = ((uint32_t)((uint64_t)x << *z) >> 15) & 0x1FFFF;
  y0 = (uint64_t)reciprocal_table[(m >> 11) & 31];
  e = (((uint64_t)1 << 33) - m * y0) >> 16;
  *y = (uint32_t)((y0 * e) >> 16);
}

void mh_model_wavg_reciprocal(int x, int *y, int *z)
{
  uint32_t value;

  mh_wavg_reciprocal((uint32_t)x, &value, z);
  *y = (int)value;
}

int mh_wavg_reciprocal_entry(int i)
{
  if (!reciprocal_table[0])
    table_build();
  return reciprocal_table[i & 31];
}

void mh_wavg_reset(mh_wavg_t *a, int num_sc)
{
  memset(a, 0, sizeof *a);
  a->num_sc = num_sc;
  for (int sc = 0; sc < MH_NUM_SC; sc++) {
    a->state[sc] = RESTORING;
    a->settle_end[sc] = -1;
    a->noisy_clock[sc] = -1000;
  }
  a->quiet_restart = -1;
  mh_wavg_snapshot(a, &a->status_now);
  for (int t = 0; t < MH_WAVG_RING; t++)
    a->status[t] = a->status_now;
}

mh_wavg_word_t *mh_wavg_word(mh_wavg_t *a, int n) { return word_at(a, n); }

/* configuration that the per-interval steps use in clock t */
static const mh_cfg_t *interval_cfg(mh_wavg_t *a, int t)
{
  int n = t - 23;
  return &word_at(a, n < 0 ? 0 : n)->cfg;
}

/* products, sum and quadrant unwrap of word n, with the weights read in clock n + 23 */
static void average(mh_wavg_t *a, int n)
{
  mh_wavg_word_t *w = word_at(a, n);
  int previous = n >= 1 ? word_at(a, n - 1)->phi[3] : 0;

  for (int lane = 0; lane < MH_NUM_LANES; lane++) {
    int64_t sum = 0;
    int contributes = 0;
    int average_phase;
    for (int sc = 0; sc < a->num_sc; sc++) {
      w->keep[sc][lane] &= !a->settle[sc];
      if (!w->keep[sc][lane])
        continue;
      sum += a->weight[sc] * w->delta[sc][lane];
      contributes |= a->weight[sc] != 0;
    }
    average_phase = (int)mh_mod(w->anchor[lane] + ((sum + (1 << 19)) >> 20), 4096);
    w->phi[lane] = contributes || w->anchor_sc[lane] >= 0
                       ? (int)mh_mod(previous + wrap_quarter(average_phase - previous), 4096)
                       : previous;
  }
}

/* interval stage of word n in clock t = n + 28 */
static void interval_stage(mh_wavg_t *a, int n, int t)
{
  mh_wavg_word_t *w = word_at(a, n);
  int position;

  for (int sc = 0; sc < a->num_sc; sc++)
    for (int lane = 0; lane < MH_NUM_LANES; lane++)
      w->phase[sc][lane] = (int)mh_mod(w->phi[lane] + a->offset[sc], 4096);

  if (n == 0) {
    position = 0;
  } else {
    int next = (a->position + 1) & 15;
    int ref = a->reference;
    int rephase = a->ref_live && (w->lane_valid[ref] & w->pilot[ref]) && next != 0 && !a->rephased;
    position = rephase ? 0 : next;
    if (rephase)
      a->rephased = 1;
  }
  a->position = position;
  w->position = position;

  if (position != 15)
    for (int sc = 0; sc < a->num_sc; sc++)
      if (w->quiet[sc])
        a->unjudged_windows[sc] = 2;

  if (position == 0) {
    memset(a->count, 0, sizeof a->count);
    memset(a->quality_sum, 0, sizeof a->quality_sum);
    memset(a->deviation_sum, 0, sizeof a->deviation_sum);
  }
  for (int sc = 0; sc < a->num_sc; sc++) {
    int raw;
    if (!w->usable[sc][0])
      continue;
    raw = (int)mh_mod(w->v[sc][0] - w->phi[0], 4096);
    if (a->count[sc] == 0)
      a->base[sc] = raw & 1023;
    a->count[sc]++;
    a->quality_sum[sc] += w->quality[sc][0];
    a->deviation_sum[sc] += wrap_quarter(raw - a->base[sc]);
  }

  w->boundary = position == 15;
  if (position == 15) {
    mh_wavg_boundary_t *b = &a->boundaries[a->next_boundary++ & 3];
    memset(b, 0, sizeof *b);
    b->in_use = 1;
    b->clock = t;
    for (int sc = 0; sc < a->num_sc; sc++) {
      int windows = w->quiet[sc] ? 2 : a->unjudged_windows[sc];
      b->unjudged[sc] = windows != 0;
      a->unjudged_windows[sc] = windows > 0 ? windows - 1 : 0;
    }
    memcpy(b->count, a->count, sizeof b->count);
    memcpy(b->quality_sum, a->quality_sum, sizeof b->quality_sum);
    memcpy(b->deviation_sum, a->deviation_sum, sizeof b->deviation_sum);
    memcpy(b->base, a->base, sizeof b->base);
    a->rephased = 0;
  }
}

static void variance(mh_wavg_boundary_t *b, int num_sc)
{
  for (int sc = 0; sc < num_sc; sc++) {
    int n = b->count[sc];
    if (n >= 1) {
      int64_t v = ((int64_t)b->quality_sum[sc] * count_reciprocal[n] + (1 << 15)) >> 16;
      int64_t m = ((int64_t)b->deviation_sum[sc] * count_reciprocal[n] + (1 << 15)) >> 16;
      b->variance[sc] = (int)(v < 16 ? 16 : (v > 131071 ? 131071 : v));
      b->mean[sc] = wrap_quarter(b->base[sc] + (int)m);
    } else {
      b->variance[sc] = 131071;
      b->mean[sc] = 0;
    }
  }
}

static void decide(mh_wavg_t *a, mh_wavg_boundary_t *b, int t, const mh_wavg_io_t *io)
{
  const mh_cfg_t *cfg = interval_cfg(a, t);
  int lock = io->locked(io->context, t);
  int min_valid = cfg->min_valid > 1 ? cfg->min_valid : 1;
  int fail_need = cfg->fail_count > 1 ? cfg->fail_count : 1;
  int restore_need = cfg->restore_count > 1 ? cfg->restore_count : 1;

  b->reference_before = a->reference;

  for (int sc = 0; sc < a->num_sc; sc++) {
    int enable = cfg->enable[sc];
    int acquiring = io->acquiring(io->context, t, sc);
    int low = b->count[sc] < min_valid;
    int high = b->variance[sc] > cfg->var_threshold;
    int bad = low || (high && lock);
    int good = lock && !low && !high;
    int before = a->state[sc];
    int count_before = a->fail_count[sc];
    int settle = a->settle[sc];
    int judged = !b->unjudged[sc];

    /* the windows of a quiet restart take the first two rules only */
    if (!enable || acquiring || (before != FAILED && a->restore_pending[sc])) {
      a->state[sc] = RESTORING;
      a->fail_count[sc] = a->restore_count[sc] = 0;
      judged = 1;
    } else if (judged && before == FAILED) {
      if (good && ++a->restore_count[sc] >= restore_need) {
        a->state[sc] = RESTORING;
        a->fail_count[sc] = a->restore_count[sc] = 0;
      } else if (bad) {
        a->restore_count[sc] = 0;
      }
    } else if (judged && bad) {
      if (++a->fail_count[sc] >= fail_need) {
        a->state[sc] = FAILED;
        a->fail_count[sc] = a->restore_count[sc] = 0;
      }
    } else if (judged && before == RESTORING) {
      a->state[sc] = TRACKING;
      a->fail_count[sc] = 0;
      a->settle_end[sc] = t + 3;
      b->restored[sc] = 1;
    } else if (judged && good) {
      a->fail_count[sc] = 0;
    }

    /* settle count, the refinement closes the fresh period */
    b->tracked[sc] = before == TRACKING && a->state[sc] == TRACKING;
    b->settle_before[sc] = settle;
    b->refined[sc] = b->tracked[sc] && settle == 1 && sc != b->reference_before && !bad;
    if (b->restored[sc])
      a->settle[sc] = 2;
    else if (a->state[sc] != TRACKING)
      a->settle[sc] = 0;
    else if (b->tracked[sc] && settle == 1 && sc != b->reference_before && bad)
      a->settle[sc] = 1;
    else if (b->tracked[sc] && settle)
      a->settle[sc] = settle - 1;

    /* only a decision that moves the offset excludes the subcarrier in B + 4 to B + 6 */
    if (b->refined[sc])
      a->settle_end[sc] = t + 3;

    b->live[sc] = enable && !acquiring && a->state[sc] != FAILED;
    b->healthy[sc] = enable && !acquiring && a->state[sc] == TRACKING;
    b->settled[sc] = b->healthy[sc] && !a->settle[sc];
    b->active[sc] = b->settled[sc] && !low;
    a->live[sc] = b->live[sc];
    a->settled[sc] = b->settled[sc];
    a->noisy_clear[sc] = !high && a->noisy_clock[sc] < t - 8;
    if (judged && a->fail_count[sc] == 0)
      a->high[sc] = 0;
    else if (judged && a->fail_count[sc] == count_before + 1 && high)
      a->high[sc] = 1;
    if (a->restore_wait[sc] == 0)
      a->restore_pending[sc] = 0;
  }
}

static void choose_reference(mh_wavg_t *a, mh_wavg_boundary_t *b, int t)
{
  int found = mh_pick_reference(interval_cfg(a, t)->pref_ref, a->num_sc, a->reference, a->ref_live, b->settled,
                                 b->healthy, b->live);

  if (found >= 0)
    a->reference = found;
  a->ref_live = found >= 0;
}

static void move_offsets(mh_wavg_t *a, mh_wavg_boundary_t *b, int t)
{
  int shift = interval_cfg(a, t)->track_shift;

  for (int sc = 0; sc < a->num_sc; sc++) {
    int m = b->mean[sc];
    int step = shift ? (int)mh_asr(m + (1 << (shift - 1)), shift) : m;
    if (b->restored[sc] || b->refined[sc])
      a->offset[sc] = (int)mh_mod(a->offset[sc] + m, 4096);
    else if (b->tracked[sc] && !b->settle_before[sc] && sc != a->reference)
      a->offset[sc] = (int)mh_mod(a->offset[sc] + step, 4096);
  }
}

void mh_model_wavg_weights(int num_sc, const int *variance, const int *active, int reference, int *raw,
                           int *weight)
{
  uint32_t sum = 0, y_sum;
  int z_sum, target = -1, total = 0;

  for (int sc = 0; sc < num_sc; sc++) {
    uint32_t y;
    int z;
    mh_wavg_reciprocal((uint32_t)variance[sc], &y, &z);
    raw[sc] = (int)(y << (z - 15));
    sum += active[sc] ? (uint32_t)raw[sc] : 0;
    weight[sc] = 0;
  }
  if (!sum)
    return;
  mh_wavg_reciprocal(sum, &y_sum, &z_sum);
  for (int sc = 0; sc < num_sc; sc++) {
    uint32_t r = active[sc] ? (uint32_t)raw[sc] : 0;
    uint32_t fraction = ((uint32_t)((uint64_t)r << z_sum) >> 15) & 0x1FFFF;
    weight[sc] = (int)(((uint64_t)fraction * y_sum) >> 16);
    total += weight[sc];
  }
  if (reference >= 0 && reference < num_sc && active[reference])
    target = reference;
  for (int sc = 0; sc < num_sc && target < 0; sc++)
    if (active[sc])
      target = sc;
  if (target >= 0)
    weight[target] += 65536 - total;
}

static void start_ramp(mh_wavg_t *a, mh_wavg_boundary_t *b)
{
  int in_use_zero = 1, new_zero = 1;

  for (int sc = 0; sc < a->num_sc; sc++) {
    in_use_zero &= a->weight[sc] == 0;
    new_zero &= b->weight[sc] == 0;
  }
  a->ramp_left = 0;
  if (in_use_zero || new_zero) {
    for (int sc = 0; sc < a->num_sc; sc++)
      a->weight[sc] = 16 * (int64_t)b->weight[sc];
    return;
  }
  for (int sc = 0; sc < a->num_sc; sc++)
    a->ramp_step[sc] = b->weight[sc] - a->weight[sc] / 16;
  a->ramp_left = 16;
}

/* per-interval work of one boundary in clock t */
static void boundary_work(mh_wavg_t *a, mh_wavg_boundary_t *b, int t, const mh_wavg_io_t *io)
{
  int step = t - b->clock;

  if (step == 2)
    variance(b, a->num_sc);
  if (step == 3) {
    decide(a, b, t, io);
    mh_model_wavg_weights(a->num_sc, b->variance, b->active, -1, b->raw, b->weight);
  }
  if (step == 4)
    choose_reference(a, b, t);
  if (step == 5)
    move_offsets(a, b, t);
  if (step >= 8 && step < 8 + MH_NUM_SC && step - 8 < a->num_sc) {
    int sc = step - 8;
    uint32_t snr = (uint32_t)b->raw[sc] >> 8;
    a->snr[sc] = b->count[sc] >= 1 ? (int)(snr > 65535 ? 65535 : snr) : 0;
  }
  if (step == 17)
    mh_model_wavg_weights(a->num_sc, b->variance, b->active, a->reference, b->raw, b->weight);
  if (step == 33) {
    start_ramp(a, b);
    b->in_use = 0;
  }
}

/* pilot qualifier of word n, lock and settled as they stand in clock t = n + 28 */
static void qualify(mh_wavg_t *a, int n, int t, const mh_wavg_io_t *io)
{
  int locked = io->locked(io->context, t);

  for (int sc = 0; sc < a->num_sc; sc++)
    word_at(a, n)->qualified[sc] = locked && a->settled[sc];
}

static void run_clock(mh_wavg_t *a, int t, const mh_wavg_io_t *io)
{
  int requests[MH_NUM_SC];
  int n;

  memset(requests, 0, sizeof requests);

  n = t - 21;
  if (n >= 0) {
    mh_wavg_word_t *w = word_at(a, n);
    for (int sc = 0; sc < a->num_sc; sc++)
      for (int lane = 0; lane < MH_NUM_LANES; lane++)
        w->v[sc][lane] = (int)mh_mod(w->u[sc][lane] - a->offset[sc], 4096);
  }

  n = t - 22;
  if (n >= 0) {
    mh_wavg_word_t *w = word_at(a, n);
    int ref = a->reference;
    int excluded[MH_NUM_SC];
    w->psi = n >= 6 ? word_at(a, n - 6)->phi[3] : 0;
    for (int sc = 0; sc < a->num_sc; sc++) {
      excluded[sc] = io->acquiring(io->context, t, sc) || a->state[sc] == RESTORING || a->restore_pending[sc] ||
                     t <= a->settle_end[sc];
      for (int lane = 0; lane < MH_NUM_LANES; lane++) {
        int usable = ((w->lane_valid[sc] >> lane) & 1) && w->cfg.enable[sc];
        w->usable[sc][lane] = usable;
        if (usable && w->quality[sc][lane] > w->cfg.var_threshold) {
          a->noisy_set[sc] = 1;
          a->noisy_clock[sc] = t;
        }
        w->ok[sc][lane] = usable && w->quality[sc][lane] <= w->cfg.outlier_quality && !excluded[sc];
      }
    }

    /* mass skew change at the commit marker, against the skews of the previous word */
    if (w->commit) {
      const mh_cfg_t *before = &word_at(a, n - 1)->cfg;
      int mass = n > 0 && a->ref_live && w->cfg.skew[ref] != before->skew[ref];
      for (int sc = 0; sc < a->num_sc && mass; sc++)
        if (sc != ref && a->live[sc] && !a->noisy[sc] && !a->high[sc] && a->weight[sc] != 0 && !excluded[sc] &&
            !a->settle[sc] && w->cfg.enable[sc] && w->cfg.skew[sc] == before->skew[sc])
          mass = 0;
      a->quiet_restart = mass ? ref : -1;
    }
    for (int sc = 0; sc < a->num_sc; sc++) {
      requests[sc] |= w->restart[sc] && sc != a->quiet_restart;
      w->quiet[sc] = w->restart[sc] && sc == a->quiet_restart;
    }

    /* anchor and deviations */
    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      int anchor = -1;
      int can[MH_NUM_SC] = {0};
      int signal[MH_NUM_SC] = {0};
      int contributor = 0;
      for (int sc = 0; sc < a->num_sc; sc++) {
        signal[sc] = w->usable[sc][lane] && w->quality[sc][lane] <= w->cfg.var_threshold && !a->noisy[sc];
        can[sc] = w->ok[sc][lane] && signal[sc] && a->live[sc] && !a->high[sc];
        contributor |= signal[sc] && w->ok[sc][lane] && !a->settle[sc] && a->weight[sc] != 0;
      }
      if (can[ref] && a->weight[ref] != 0)
        anchor = ref;
      for (int sc = 0; sc < a->num_sc && anchor < 0; sc++)
        if (sc != ref && can[sc] && a->weight[sc] != 0 && !a->settle[sc])
          anchor = sc;
      if (anchor < 0 && (can[ref] || (signal[ref] && !contributor)))
        anchor = ref;
      for (int sc = 0; sc < a->num_sc && anchor < 0; sc++)
        if (sc != ref && can[sc])
          anchor = sc;
      for (int sc = 0; sc < a->num_sc && anchor < 0 && !contributor; sc++)
        if (signal[sc])
          anchor = sc;
      w->anchor_sc[lane] = anchor;
      w->ref_ready[lane] = w->usable[ref][lane] && w->quality[ref][lane] <= w->cfg.outlier_quality &&
                           w->quality[ref][lane] <= w->cfg.var_threshold && !a->noisy[ref] && a->live[ref] &&
                           !a->high[ref];
      w->anchor[lane] = anchor >= 0 ? w->v[anchor][lane] : w->psi;
      for (int sc = 0; sc < a->num_sc; sc++) {
        int delta = wrap_quarter(w->v[sc][lane] - w->anchor[lane]);
        int magnitude = delta < 0 ? -delta : delta;
        w->delta[sc][lane] = delta;
        w->keep[sc][lane] = w->ok[sc][lane] && (anchor < 0 || magnitude <= 4 * w->cfg.outlier_phase);
      }
    }
  }

  n = t - 23;
  if (n >= 0)
    average(a, n);

  n = t - 28;
  if (n >= 0) {
    qualify(a, n, t, io);
    interval_stage(a, n, t);
  }

  for (int k = 0; k < 4; k++)
    if (a->boundaries[k].in_use)
      boundary_work(a, &a->boundaries[k], t, io);

  if (a->ramp_left > 0) {
    for (int sc = 0; sc < a->num_sc; sc++)
      a->weight[sc] += a->ramp_step[sc];
    a->ramp_left--;
  }

  for (int sc = 0; sc < a->num_sc; sc++) {
    a->noisy[sc] = a->noisy_set[sc] || (a->noisy[sc] && !a->noisy_clear[sc]);
    a->noisy_set[sc] = a->noisy_clear[sc] = 0;
    int pulse = io->restore(io->context, t, sc);
    int wait = a->restore_wait[sc] > 0 ? a->restore_wait[sc] - 1 : 0;
    if (pulse || requests[sc]) {
      int load = RESTORE_WAIT + (pulse ? (io->skew(io->context, t, sc) + 3) / 4 : 0);
      a->restore_pending[sc] = 1;
      wait = wait > load ? wait : load;
    }
    a->restore_wait[sc] = wait;
  }

  {
    int failed = 0, before = a->failed_at[mh_mod(t, MH_WAVG_RING)];
    for (int sc = 0; sc < a->num_sc; sc++) {
      failed |= (a->state[sc] == FAILED) << sc;
      if (io->failed && ((failed ^ before) >> sc & 1))
        io->failed(io->context, t + 1, sc, (failed >> sc) & 1);
    }
    a->failed_at[mh_mod(t + 1, MH_WAVG_RING)] = failed;
  }
}

void mh_wavg_run(mh_wavg_t *a, int last_clock, const mh_wavg_io_t *io)
{
  while (a->clock <= last_clock) {
    run_clock(a, a->clock, io);
    mh_wavg_snapshot(a, &a->status_now);
    a->status[mh_mod(a->clock + 1, MH_WAVG_RING)] = a->status_now;
    a->clock++;
  }
}

void mh_wavg_snapshot(const mh_wavg_t *a, mh_wavg_status_t *s)
{
  int any = 0;

  for (int sc = 0; sc < MH_NUM_SC; sc++) {
    s->weight[sc] = (int)(a->weight[sc] / 16);
    s->weight_raw[sc] = (int)a->weight[sc];
    s->offset[sc] = a->offset[sc];
    s->snr[sc] = a->snr[sc];
    s->failed[sc] = a->state[sc] == FAILED;
    s->state[sc] = a->state[sc];
    s->settle[sc] = a->settle[sc];
    s->live[sc] = a->live[sc];
    any |= a->weight[sc] != 0;
  }
  s->phase_valid = any;
  s->reference = a->reference;
  s->ref_live = a->ref_live;
}

int mh_wavg_failed(const mh_wavg_t *a, int t) { return a->failed_at[mh_mod(t, MH_WAVG_RING)]; }

const mh_wavg_status_t *mh_wavg_status(const mh_wavg_t *a, int t) { return &a->status[mh_mod(t, MH_WAVG_RING)]; }
