#include <complex.h>
#include <math.h>
#include <string.h>
#include "mh_model.h"
#include "mh_adapt.h"

#define WORD_RING 64
#define CLOCK_RING 64
#define INTERVAL 16
#define ALIGN_CLOCKS 32
#define UPDATE_CLOCK 23
#define MODE_CLOCK 21
#define STATS_CLOCK 12
#define LOCK_WORD 18
#define RESEED_WAIT 48
#define RECENT_DEROTATION 32
#define LEAK_OFFSET 4
#define STATE_FRAC 18
#define STATE_LIMIT 2.0
#define ERROR_LIMIT 4095.0

enum { MODE_FROZEN, MODE_CMA, MODE_DD, MODE_AUTO };
enum { ALIGN_IDLE, ALIGN_WAITING, ALIGN_RUNNING };

typedef struct {
  mh_dadapt_in_t in;
  double theta;
} dword_t;

typedef struct {
  int mode_in_use;
  int acquiring;
  int restore;
} dclock_t;

typedef struct {
  double complex h[MH_NUM_COEF];
  int dd_phase;
  int good_count;
  double dispersion;
  int count;
  double complex cross, last_cross;
  int align;
  int align_start;
  int align_end;
  int derotated;
  int boundary_locked;
  double alpha;
  int degenerate;
  int checked_clock;
  int restore_next;
  int reseed_align;
  int reseeds;
  dword_t words[WORD_RING];
  dclock_t clocks[CLOCK_RING];
} dsc_t;

static dsc_t dscs[MH_NUM_SC];
static mh_cfg_t dcfg;
static int locked_ring[WORD_RING];

static dword_t *dword_at(dsc_t *s, int n) { return &s->words[mh_mod(n, WORD_RING)]; }
static dclock_t *dclock_at(dsc_t *s, int t) { return &s->clocks[mh_mod(t, CLOCK_RING)]; }

static double clamp(double v, double limit) { return v > limit ? limit : (v < -limit ? -limit : v); }

static double complex clamp_complex(double complex v, double limit)
{
  return clamp(creal(v), limit) + I * clamp(cimag(v), limit);
}

void mh_dadapt_reset(const mh_cfg_t *cfg)
{
  memset(dscs, 0, sizeof dscs);
  memset(locked_ring, 0, sizeof locked_ring);
  dcfg = *cfg;
  for (int sc = 0; sc < MH_NUM_SC; sc++) {
    dsc_t *s = &dscs[sc];
    for (int c = 0; c < MH_NUM_COEF; c++)
      s->h[c] = (cfg->coef_re[sc][c] + I * cfg->coef_im[sc][c]) / 1024.0;
    s->checked_clock = -1000;
    s->derotated = -1000;
    s->align = ALIGN_IDLE;
  }
}

void mh_dadapt_word(int word, int sc, const mh_dadapt_in_t *in)
{
  if (sc < 0 || sc >= MH_NUM_SC)
    return;
  dword_at(&dscs[sc], word)->in = *in;
  dword_at(&dscs[sc], word)->theta = 0.0;
}

void mh_dadapt_locked(int word, int locked) { locked_ring[mh_mod(word, WORD_RING)] = locked; }

void mh_dadapt_block(int block, int sc, double theta)
{
  if (sc < 0 || sc >= MH_NUM_SC || block < 0)
    return;
  dword_at(&dscs[sc], block)->theta = theta;
}

static double complex cma_error(const dword_t *w, int pol)
{
  double complex y = w->in.y[pol];
  double d = (64.0 * dcfg.cma_radius - creal(y) * creal(y) - cimag(y) * cimag(y)) / 256.0;

  return clamp_complex(y * d / 64.0, ERROR_LIMIT);
}

static double level(double v) { return v < -2.0 ? -3.0 : (v < 0.0 ? -1.0 : (v < 2.0 ? 1.0 : 3.0)); }

/* the decision on z derotated by theta, rotated back by theta and the NCO phase into the y domain */
static double complex dd_error(const dword_t *w, int pol)
{
  double complex r = w->in.z[pol][0] * cexp(-2.0 * M_PI * I * w->theta);
  double complex decision = 64.0 * (level(creal(r)) + I * level(cimag(r)));

  return decision * cexp(2.0 * M_PI * I * (w->theta + w->in.nco_phase)) - w->in.y[pol];
}

static void accumulate(dsc_t *s, const dword_t *w)
{
  double r2 = 64.0 * dcfg.cma_radius;
  double complex fourth[MH_NUM_POL] = {0.0, 0.0};

  if (!w->in.valid)
    return;
  for (int pol = 0; pol < MH_NUM_POL; pol++) {
    double complex y = w->in.y[pol];
    s->dispersion += fabs(creal(y) * creal(y) + cimag(y) * cimag(y) - r2);
    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      double complex z2 = w->in.z[pol][lane] * w->in.z[pol][lane];
      fourth[pol] += z2 * z2;
    }
  }
  s->cross += fourth[1] * conj(fourth[0]);
  s->count++;
}

static int degenerate(const double complex *h)
{
  double complex m[MH_NUM_ROWS], det;
  double n_x, n_y, t = dcfg.degen_threshold / 4096.0;

  for (int row = 0; row < MH_NUM_ROWS; row++) {
    m[row] = 0.0;
    for (int tap = 0; tap < MH_NUM_TAPS; tap++)
      m[row] += h[row * MH_NUM_TAPS + tap];
  }
  det = m[0] * m[3] - m[1] * m[2];
  n_x = creal(m[0] * conj(m[0]) + m[1] * conj(m[1]));
  n_y = creal(m[2] * conj(m[2]) + m[3] * conj(m[3]));
  return creal(det * conj(det)) < t * t * n_x * n_y;
}

static int configured_mode(int sc) { return dcfg.adapt_mode[sc]; }

void mh_dadapt_clock(int t, int sc, int failed)
{
  dsc_t *s = &dscs[sc];
  dclock_t *now = dclock_at(s, t);
  int mode = configured_mode(sc);
  int boundary = mh_mod(t, INTERVAL) == INTERVAL - 1;
  int held = s->align == ALIGN_RUNNING && t <= s->align_end;
  int align_busy = held || s->align == ALIGN_WAITING;
  int align_idle = s->align == ALIGN_IDLE;
  int align_mode = mode != MODE_FROZEN;
  int reseed = 0;
  double complex next[MH_NUM_COEF];

  if (mode != MODE_AUTO) {
    s->dd_phase = 0;
    s->good_count = 0;
  }
  now->mode_in_use = mode == MODE_AUTO ? (s->dd_phase ? MODE_DD : MODE_CMA) : mode;
  now->acquiring = now->mode_in_use == MODE_CMA || s->reseed_align;
  now->restore = s->restore_next;
  s->restore_next = 0;

  /* degenerate check in the subcarrier's slot */
  if (mh_mod(t, INTERVAL) == sc) {
    s->degenerate = degenerate(s->h);
    s->checked_clock = t;
  }

  /* interval statistics */
  if (t - STATS_CLOCK >= 0)
    accumulate(s, dword_at(s, t - STATS_CLOCK));

  memcpy(next, s->h, sizeof next);

  /* gradient update of word t - 23 with the mode of clock t - 2 */
  {
    int n = t - UPDATE_CLOCK;
    const dclock_t *sel = dclock_at(s, n + MODE_CLOCK);
    const dword_t *w = dword_at(s, n);
    int dd_locked = sel->mode_in_use == MODE_DD && n + MODE_CLOCK - LOCK_WORD >= 0 &&
                    locked_ring[mh_mod(n + MODE_CLOCK - LOCK_WORD, WORD_RING)];
    if (n >= 0 && w->in.valid && (sel->mode_in_use == MODE_CMA || dd_locked)) {
      int cma = sel->mode_in_use == MODE_CMA;
      double step = ldexp(1.0, -((cma ? dcfg.mu_cma : dcfg.mu_dd) + STATE_FRAC));
      double leak = dcfg.leak_shift ? ldexp(1.0, -(dcfg.leak_shift + LEAK_OFFSET)) : 0.0;
      const dword_t *prev = dword_at(s, n - 1);
      double complex e[MH_NUM_POL];
      for (int pol = 0; pol < MH_NUM_POL; pol++)
        e[pol] = cma ? cma_error(w, pol) : dd_error(w, pol);
      for (int row = 0; row < MH_NUM_ROWS; row++) {
        int out = row / 2, in = row % 2;
        if (held && out == 1)
          continue;
        for (int tap = 0; tap < MH_NUM_TAPS; tap++) {
          int c = row * MH_NUM_TAPS + tap, k = 3 - tap;
          double complex x = k >= 0 ? w->in.x[in][k] : (n >= 1 ? prev->in.x[in][k + 8] : 0.0);
          next[c] = clamp_complex(s->h[c] + e[out] * conj(x) * step - s->h[c] * leak, STATE_LIMIT);
        }
      }
    }
  }

  /* end of a running alignment */
  if (align_mode && s->align == ALIGN_RUNNING && t == s->align_end) {
    for (int c = 2 * MH_NUM_TAPS; c < MH_NUM_COEF; c++)
      next[c] = clamp_complex(s->h[c] * cexp(-2.0 * M_PI * I * s->alpha), STATE_LIMIT);
    s->align = ALIGN_IDLE;
    s->derotated = t;
    s->restore_next = 1;
  }

  if (boundary) {
    int start_align = 0;
    int locked = t >= LOCK_WORD && locked_ring[mh_mod(t - LOCK_WORD, WORD_RING)];
    int locked_before = s->boundary_locked;
    int recent = t - s->derotated <= RECENT_DEROTATION;
    int good = locked && s->count == INTERVAL && s->dispersion / 2048.0 < dcfg.cma_threshold;

    if (s->degenerate && mode != MODE_FROZEN && !align_busy && s->checked_clock > t - INTERVAL) {
      reseed = 1;
      for (int tap = 0; tap < MH_NUM_TAPS; tap++) {
        next[2 * MH_NUM_TAPS + tap] = clamp_complex(-conj(s->h[1 * MH_NUM_TAPS + MH_NUM_TAPS - 1 - tap]), STATE_LIMIT);
        next[3 * MH_NUM_TAPS + tap] = clamp_complex(conj(s->h[0 * MH_NUM_TAPS + MH_NUM_TAPS - 1 - tap]), STATE_LIMIT);
      }
    }

    /* the wait after a re-seed ends only with lock at this boundary and the one before */
    if (s->align == ALIGN_WAITING && t >= s->align_start && locked && locked_before)
      start_align = 1;
    if (mode == MODE_AUTO && !s->dd_phase) {
      int needed = dcfg.cma_intervals ? dcfg.cma_intervals : 1;
      s->good_count = good ? s->good_count + 1 : 0;
      if (s->good_count >= needed) {
        s->dd_phase = 1;
        s->good_count = 0;
        s->restore_next = 1;
        if (!held && s->align != ALIGN_WAITING && !reseed && !recent)
          start_align = 1;
      }
    } else if (mode == MODE_AUTO && s->dd_phase && failed) {
      s->dd_phase = 0;
    }

    if (start_align) {
      s->align = ALIGN_RUNNING;
      s->align_end = t + ALIGN_CLOCKS;
      s->alpha = carg(s->cross + s->last_cross) / (2.0 * M_PI) / 4.0;
    }
    if (reseed) {
      s->align = ALIGN_WAITING;
      s->align_start = t + RESEED_WAIT;
      s->reseeds++;
      s->restore_next = 1;
    }
    s->boundary_locked = locked;
    s->dispersion = 0.0;
    s->count = 0;
    s->last_cross = s->cross;
    s->cross = 0.0;
    s->degenerate = 0;
  }

  /* a configured frozen mode cancels the alignment at the end of the clock */
  if (!align_mode)
    s->align = ALIGN_IDLE;
  if (!align_mode)
    s->reseed_align = 0;
  else if (reseed)
    s->reseed_align = 1;
  else if (align_idle)
    s->reseed_align = 0;

  memcpy(s->h, next, sizeof next);
}

void mh_dadapt_taps(int sc, double complex *h)
{
  if (sc >= 0 && sc < MH_NUM_SC)
    memcpy(h, dscs[sc].h, sizeof dscs[sc].h);
}

int mh_dadapt_acquiring(int clock, int sc) { return dclock_at(&dscs[sc], clock)->acquiring; }

int mh_dadapt_restore(int clock, int sc) { return dclock_at(&dscs[sc], clock)->restore; }

int mh_dadapt_reseeds(int sc) { return dscs[sc].reseeds; }
