#include <math.h>
#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"

enum { TRACKING, RESTORING, FAILED };

static mh_dwavg_word_t *word_at(mh_dwavg_t *a, int n) { return &a->words[mh_mod(n, MH_WAVG_RING)]; }

static double wrap_quarter(double v) { return v - 1024.0 * floor((v + 512.0) / 1024.0); }

static double turn(double v) { return v - 4096.0 * floor(v / 4096.0); }

void mh_dwavg_reset(mh_dwavg_t *a, int num_sc)
{
  memset(a, 0, sizeof *a);
  a->num_sc = num_sc;
  for (int sc = 0; sc < MH_NUM_SC; sc++) {
    a->state[sc] = RESTORING;
    a->settle_end[sc] = -1;
    a->noisy_clock[sc] = -1000;
  }
}

mh_dwavg_word_t *mh_dwavg_word(mh_dwavg_t *a, int n) { return word_at(a, n); }

int mh_dwavg_failed(const mh_dwavg_t *a, int t) { return a->failed_at[mh_mod(t, MH_WAVG_RING)]; }

static const mh_cfg_t *interval_cfg(mh_dwavg_t *a, int t)
{
  int n = t - 23;
  return &word_at(a, n < 0 ? 0 : n)->cfg;
}

static void average(mh_dwavg_t *a, int n)
{
  mh_dwavg_word_t *w = word_at(a, n);
  double previous = n >= 1 ? word_at(a, n - 1)->phi[3] : 0.0;

  for (int lane = 0; lane < MH_NUM_LANES; lane++) {
    double sum = 0.0;
    int contributes = 0;
    for (int sc = 0; sc < a->num_sc; sc++) {
      w->keep[sc][lane] &= !a->settle[sc];
      if (!w->keep[sc][lane])
        continue;
      sum += a->weight[sc] * w->delta[sc][lane];
      contributes |= a->weight[sc] != 0.0;
    }
    w->phi[lane] = contributes || w->anchor_sc[lane] >= 0 ? turn(previous + wrap_quarter(w->anchor[lane] + sum - previous))
                                                          : previous;
  }
}

static void interval_stage(mh_dwavg_t *a, int n, int t)
{
  mh_dwavg_word_t *w = word_at(a, n);
  int position;

  for (int sc = 0; sc < a->num_sc; sc++)
    for (int lane = 0; lane < MH_NUM_LANES; lane++)
      w->phase[sc][lane] = turn(w->phi[lane] + a->offset[sc]);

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

  if (position == 0) {
    memset(a->count, 0, sizeof a->count);
    memset(a->quality_sum, 0, sizeof a->quality_sum);
    memset(a->deviation_sum, 0, sizeof a->deviation_sum);
  }
  for (int sc = 0; sc < a->num_sc; sc++) {
    double raw;
    if (!w->usable[sc][0])
      continue;
    raw = turn(w->v[sc][0] - w->phi[0]);
    if (a->count[sc] == 0)
      a->base[sc] = fmod(raw, 1024.0);
    a->count[sc]++;
    a->quality_sum[sc] += w->quality[sc][0];
    a->deviation_sum[sc] += wrap_quarter(raw - a->base[sc]);
  }

  if (position == 15) {
    mh_dwavg_boundary_t *b = &a->boundaries[a->next_boundary++ & 3];
    memset(b, 0, sizeof *b);
    b->in_use = 1;
    b->clock = t;
    memcpy(b->count, a->count, sizeof b->count);
    memcpy(b->quality_sum, a->quality_sum, sizeof b->quality_sum);
    memcpy(b->deviation_sum, a->deviation_sum, sizeof b->deviation_sum);
    memcpy(b->base, a->base, sizeof b->base);
    a->rephased = 0;
  }
}

static void decide(mh_dwavg_t *a, mh_dwavg_boundary_t *b, int t, const mh_wavg_io_t *io)
{
  const mh_cfg_t *cfg = interval_cfg(a, t);
  int lock = io->locked(io->context, t);
  int min_valid = cfg->min_valid > 1 ? cfg->min_valid : 1;
  int fail_need = cfg->fail_count > 1 ? cfg->fail_count : 1;
  int restore_need = cfg->restore_count > 1 ? cfg->restore_count : 1;

  b->reference_before = a->reference;

  for (int sc = 0; sc < a->num_sc; sc++) {
    int n = b->count[sc];
    int enable = cfg->enable[sc];
    int acquiring = io->acquiring(io->context, t, sc);
    int low, high, bad, good, before = a->state[sc];
    int count_before = a->fail_count[sc];
    int settle = a->settle[sc];

    b->variance[sc] = n ? fmax(b->quality_sum[sc] / n, 16.0) : 131071.0;
    b->mean[sc] = n ? wrap_quarter(b->base[sc] + b->deviation_sum[sc] / n) : 0.0;
    low = n < min_valid;
    high = b->variance[sc] > cfg->var_threshold;
    bad = low || (high && lock);
    good = lock && !low && !high;

    if (!enable || acquiring || (before != FAILED && a->restore_pending[sc])) {
      a->state[sc] = RESTORING;
      a->fail_count[sc] = a->restore_count[sc] = 0;
    } else if (before == FAILED) {
      if (good && ++a->restore_count[sc] >= restore_need) {
        a->state[sc] = RESTORING;
        a->fail_count[sc] = a->restore_count[sc] = 0;
      } else if (bad) {
        a->restore_count[sc] = 0;
      }
    } else if (bad) {
      if (++a->fail_count[sc] >= fail_need) {
        a->state[sc] = FAILED;
        a->fail_count[sc] = a->restore_count[sc] = 0;
      }
    } else if (before == RESTORING) {
      a->state[sc] = TRACKING;
      a->fail_count[sc] = 0;
      a->settle_end[sc] = t + 3;
      b->restored[sc] = 1;
    } else if (good) {
      a->fail_count[sc] = 0;
    }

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
    if (a->fail_count[sc] == 0)
      a->high[sc] = 0;
    else if (a->fail_count[sc] == count_before + 1 && high)
      a->high[sc] = 1;
    if (a->restore_wait[sc] == 0)
      a->restore_pending[sc] = 0;
  }
}

static void choose_reference(mh_dwavg_t *a, mh_dwavg_boundary_t *b, int t)
{
  int found = mh_pick_reference(interval_cfg(a, t)->pref_ref, a->num_sc, a->reference, a->ref_live, b->settled,
                                 b->healthy, b->live);

  if (found >= 0)
    a->reference = found;
  a->ref_live = found >= 0;
}

static void move_offsets(mh_dwavg_t *a, mh_dwavg_boundary_t *b, int t)
{
  double scale = ldexp(1.0, -interval_cfg(a, t)->track_shift);

  for (int sc = 0; sc < a->num_sc; sc++) {
    if (b->restored[sc] || b->refined[sc])
      a->offset[sc] = turn(a->offset[sc] + b->mean[sc]);
    else if (b->tracked[sc] && !b->settle_before[sc] && sc != a->reference)
      a->offset[sc] = turn(a->offset[sc] + b->mean[sc] * scale);
  }
}

static void new_vector(mh_dwavg_t *a, mh_dwavg_boundary_t *b)
{
  double sum = 0.0;

  for (int sc = 0; sc < a->num_sc; sc++)
    sum += b->active[sc] ? 1.0 / b->variance[sc] : 0.0;
  for (int sc = 0; sc < a->num_sc; sc++)
    b->weight[sc] = sum > 0.0 && b->active[sc] ? 1.0 / b->variance[sc] / sum : 0.0;
}

static void start_ramp(mh_dwavg_t *a, mh_dwavg_boundary_t *b)
{
  int in_use_zero = 1, new_zero = 1;

  for (int sc = 0; sc < a->num_sc; sc++) {
    in_use_zero &= a->weight[sc] == 0.0;
    new_zero &= b->weight[sc] == 0.0;
  }
  a->ramp_left = 0;
  if (in_use_zero || new_zero) {
    for (int sc = 0; sc < a->num_sc; sc++)
      a->weight[sc] = b->weight[sc];
    return;
  }
  for (int sc = 0; sc < a->num_sc; sc++) {
    a->ramp_step[sc] = (b->weight[sc] - a->weight[sc]) / 16.0;
    a->ramp_target[sc] = b->weight[sc];
  }
  a->ramp_left = 16;
}

/* pilot qualifier of word n, lock and settled as they stand in clock t = n + 28 */
static void qualify(mh_dwavg_t *a, int n, int t, const mh_wavg_io_t *io)
{
  int locked = io->locked(io->context, t);

  for (int sc = 0; sc < a->num_sc; sc++)
    word_at(a, n)->qualified[sc] = locked && a->settled[sc];
}

static void run_clock(mh_dwavg_t *a, int t, const mh_wavg_io_t *io)
{
  int n;

  n = t - 21;
  if (n >= 0) {
    mh_dwavg_word_t *w = word_at(a, n);
    for (int sc = 0; sc < a->num_sc; sc++)
      for (int lane = 0; lane < MH_NUM_LANES; lane++)
        w->v[sc][lane] = turn(w->u[sc][lane] - a->offset[sc]);
  }

  n = t - 22;
  if (n >= 0) {
    mh_dwavg_word_t *w = word_at(a, n);
    int ref = a->reference;
    w->psi = n >= 6 ? word_at(a, n - 6)->phi[3] : 0.0;
    for (int sc = 0; sc < a->num_sc; sc++)
      for (int lane = 0; lane < MH_NUM_LANES; lane++) {
        int excluded = io->acquiring(io->context, t, sc) || a->state[sc] == RESTORING || a->restore_pending[sc] ||
                       t <= a->settle_end[sc];
        int usable = ((w->lane_valid[sc] >> lane) & 1) && w->cfg.enable[sc];
        w->usable[sc][lane] = usable;
        if (usable && w->quality[sc][lane] > w->cfg.var_threshold) {
          a->noisy_set[sc] = 1;
          a->noisy_clock[sc] = t;
        }
        w->ok[sc][lane] = usable && w->quality[sc][lane] <= w->cfg.outlier_quality && !excluded;
      }
    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      int anchor = -1;
      int can[MH_NUM_SC] = {0};
      int signal[MH_NUM_SC] = {0};
      int contributor = 0;
      for (int sc = 0; sc < a->num_sc; sc++) {
        signal[sc] = w->usable[sc][lane] && w->quality[sc][lane] <= w->cfg.var_threshold && !a->noisy[sc];
        can[sc] = w->ok[sc][lane] && signal[sc] && a->live[sc] && !a->high[sc];
        contributor |= signal[sc] && w->ok[sc][lane] && !a->settle[sc] && a->weight[sc] != 0.0;
      }
      if (can[ref] && a->weight[ref] != 0.0)
        anchor = ref;
      for (int sc = 0; sc < a->num_sc && anchor < 0; sc++)
        if (sc != ref && can[sc] && a->weight[sc] != 0.0 && !a->settle[sc])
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
      w->anchor[lane] = anchor >= 0 ? w->v[anchor][lane] : w->psi;
      for (int sc = 0; sc < a->num_sc; sc++) {
        w->delta[sc][lane] = wrap_quarter(w->v[sc][lane] - w->anchor[lane]);
        w->keep[sc][lane] =
            w->ok[sc][lane] && (anchor < 0 || fabs(w->delta[sc][lane]) <= 4 * w->cfg.outlier_phase);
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

  for (int k = 0; k < 4; k++) {
    mh_dwavg_boundary_t *b = &a->boundaries[k];
    int step = t - b->clock;
    if (!b->in_use)
      continue;
    if (step == 3)
      decide(a, b, t, io);
    if (step == 4)
      choose_reference(a, b, t);
    if (step == 5)
      move_offsets(a, b, t);
    if (step == 17)
      new_vector(a, b);
    if (step == 33) {
      start_ramp(a, b);
      b->in_use = 0;
    }
  }

  if (a->ramp_left > 0) {
    a->ramp_left--;
    for (int sc = 0; sc < a->num_sc; sc++)
      a->weight[sc] = a->ramp_left ? a->weight[sc] + a->ramp_step[sc] : a->ramp_target[sc];
  }

  for (int sc = 0; sc < a->num_sc; sc++) {
    a->noisy[sc] = a->noisy_set[sc] || (a->noisy[sc] && !a->noisy_clear[sc]);
    a->noisy_set[sc] = a->noisy_clear[sc] = 0;
    int wait = a->restore_wait[sc] > 0 ? a->restore_wait[sc] - 1 : 0;
    if (io->restore(io->context, t, sc)) {
      int load = 31 + (io->skew(io->context, t, sc) + 3) / 4;
      a->restore_pending[sc] = 1;
      wait = wait > load ? wait : load;
    }
    a->restore_wait[sc] = wait;
  }

  {
    int failed = 0;
    for (int sc = 0; sc < a->num_sc; sc++)
      failed |= (a->state[sc] == FAILED) << sc;
    a->failed_at[mh_mod(t + 1, MH_WAVG_RING)] = failed;
  }
}

void mh_dwavg_run(mh_dwavg_t *a, int last_clock, const mh_wavg_io_t *io)
{
  while (a->clock <= last_clock)
    run_clock(a, a->clock++, io);
}
