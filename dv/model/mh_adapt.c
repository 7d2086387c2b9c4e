#include <string.h>
#include "mh_model.h"
#include "mh_adapt.h"

#define WORD_RING 64
#define CLOCK_RING 64
#define FAIL_EVENTS 64
#define INTERVAL 16
#define STATE_W 20
#define STATE_FRAC 8
#define ERROR_W 13
#define ALIGN_CLOCKS 32
#define UPDATE_CLOCK 23
#define MODE_CLOCK 21
#define RADIUS_CLOCK 19
#define DISPERSION_CLOCK 10
#define STATS_CLOCK 12
#define LOCK_WORD 18
#define RESEED_WAIT 48
#define RECENT_DEROTATION 32
#define LEAK_OFFSET 4

enum { MODE_FROZEN, MODE_CMA, MODE_DD, MODE_AUTO };
enum { ALIGN_IDLE, ALIGN_WAITING, ALIGN_RUNNING };

typedef struct {
  mh_adapt_in_t in;
  int index;
  int locked;
} word_t;

typedef struct {
  int mode;
  int mu_cma, mu_dd, leak_shift;
  int cma_radius, cma_threshold, cma_intervals, degen_threshold;
  int mode_in_use;
  int acquiring;
  int restore;
  int reseeds;
  int coef_re[MH_NUM_COEF], coef_im[MH_NUM_COEF];
  int64_t state_re[MH_NUM_COEF], state_im[MH_NUM_COEF];
} clock_t_;

typedef struct {
  int64_t h_re[MH_NUM_COEF], h_im[MH_NUM_COEF];
  int clock;
  int dd_phase;
  int good_count;
  int64_t dispersion;
  int count;
  int64_t cross_re, cross_im;
  int64_t last_cross_re, last_cross_im;
  int align;
  int align_start;
  int align_end;
  int derotated;
  int boundary_locked;
  int alpha;
  int degenerate;
  int checked_clock;
  int last_load;
  int reseed_pulse;
  int reseed_align;
  int reseeds;
  int clear_pending;
  int restore_next;
  int fail_clock[FAIL_EVENTS], fail_value[FAIL_EVENTS], fail_events;
  word_t words[WORD_RING];
  clock_t_ clocks[CLOCK_RING];
} sc_state_t;

static sc_state_t scs[MH_NUM_SC];
#define CLEAR_RING 16

static int clear_clock[MH_NUM_SC][CLEAR_RING];

static word_t *word_at(sc_state_t *s, int n) { return &s->words[mh_mod(n, WORD_RING)]; }
static clock_t_ *clock_at(sc_state_t *s, int t) { return &s->clocks[mh_mod(t, CLOCK_RING)]; }

static void identity(sc_state_t *s)
{
  memset(s->h_re, 0, sizeof s->h_re);
  memset(s->h_im, 0, sizeof s->h_im);
  s->h_re[0 * MH_NUM_TAPS + 3] = 1 << 18;
  s->h_re[3 * MH_NUM_TAPS + 3] = 1 << 18;
}

void mh_adapt_reset(void)
{
  memset(scs, 0, sizeof scs);
  memset(clear_clock, 0xFF, sizeof clear_clock);
  for (int sc = 0; sc < MH_NUM_SC; sc++) {
    sc_state_t *s = &scs[sc];
    identity(s);
    s->clock = -1;
    s->last_load = -1000;
    s->checked_clock = -1000;
    s->derotated = -1000;
    s->align = ALIGN_IDLE;
  }
}

/* register clears of COUNT_CLEAR.RESEEDS, in the clock in which the write completes */
void mh_adapt_count_clear(int clock, int mask)
{
  for (int sc = 0; sc < MH_NUM_SC; sc++)
    if ((mask >> sc) & 1)
      clear_clock[sc][mh_mod(clock, CLEAR_RING)] = clock;
}

void mh_adapt_failed(int clock, int sc, int failed)
{
  sc_state_t *s;

  if (sc < 0 || sc >= MH_NUM_SC)
    return;
  s = &scs[sc];
  s->fail_clock[s->fail_events % FAIL_EVENTS] = clock;
  s->fail_value[s->fail_events % FAIL_EVENTS] = failed ? 1 : 0;
  s->fail_events++;
}

static int failed_at(sc_state_t *s, int clock)
{
  int best = -1, value = 0;
  int first = s->fail_events > FAIL_EVENTS ? s->fail_events - FAIL_EVENTS : 0;

  for (int k = first; k < s->fail_events; k++) {
    int c = s->fail_clock[k % FAIL_EVENTS];
    if (c <= clock && c >= best) {
      best = c;
      value = s->fail_value[k % FAIL_EVENTS];
    }
  }
  return value;
}

void mh_adapt_word(int word, int sc, const mh_adapt_in_t *in, int locked)
{
  word_t *w;

  if (sc < 0 || sc >= MH_NUM_SC)
    return;
  w = word_at(&scs[sc], word);
  w->in = *in;
  w->locked = locked;
  w->index = 8;
}

void mh_adapt_block(int block, int sc, int index)
{
  if (sc < 0 || sc >= MH_NUM_SC || block < 0)
    return;
  word_at(&scs[sc], block)->index = index;
}

/* errors of lane 0 of word n */
static void cma_error(const word_t *w, int radius, int pol, int64_t *e_re, int64_t *e_im)
{
  int64_t r2 = 64 * (int64_t)radius;
  int64_t y_re = w->in.y_re[pol], y_im = w->in.y_im[pol];
  int64_t d = mh_asr(r2 - y_re * y_re - y_im * y_im, 8);

  *e_re = mh_sat(mh_round(y_re * d, 6), ERROR_W);
  *e_im = mh_sat(mh_round(y_im * d, 6), ERROR_W);
}

static int level(int v) { return v < -128 ? -3 : (v < 0 ? -1 : (v < 128 ? 1 : 3)); }

static void dd_error(const word_t *w, int pol, int64_t *e_re, int64_t *e_im)
{
  int theta = (int)mh_mod((w->index - 8) * 64, 4096);
  int back = (int)mh_mod(theta + w->in.nco_phase, 4096);
  int r_re, r_im, c, s, a, b;

  mh_model_derotate(w->in.z_re[pol][0], w->in.z_im[pol][0], theta, &r_re, &r_im);
  a = level(r_re);
  b = level(r_im);
  mh_model_phasor(back, &c, &s);
  *e_re = mh_asr((int64_t)a * c - (int64_t)b * s + 8, 4) - w->in.y_re[pol];
  *e_im = mh_asr((int64_t)a * s + (int64_t)b * c + 8, 4) - w->in.y_im[pol];
}

/* interval statistics of one valid word */
static int64_t sym_clamp(int64_t v) { return v > 127 ? 127 : (v < -127 ? -127 : v); }

static void fourth_power(int z_re, int z_im, int64_t *v_re, int64_t *v_im)
{
  int64_t q_re = sym_clamp(mh_round(z_re, 2)), q_im = sym_clamp(mh_round(z_im, 2));
  int64_t u_re = mh_round(q_re * q_re - q_im * q_im, 3), u_im = mh_round(2 * q_re * q_im, 3);

  *v_re = mh_sat(mh_round(u_re * u_re - u_im * u_im, 10), 12);
  *v_im = mh_sat(mh_round(2 * u_re * u_im, 10), 12);
}

static void accumulate(sc_state_t *s, const word_t *w, int radius)
{
  int64_t r2 = 64 * (int64_t)radius;
  int64_t w_re[MH_NUM_POL] = {0, 0}, w_im[MH_NUM_POL] = {0, 0};

  if (!w->in.valid)
    return;
  for (int pol = 0; pol < MH_NUM_POL; pol++) {
    int64_t d = (int64_t)w->in.y_re[pol] * w->in.y_re[pol] + (int64_t)w->in.y_im[pol] * w->in.y_im[pol] - r2;
    s->dispersion += d < 0 ? -d : d;
    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      int64_t v_re, v_im;
      fourth_power(w->in.z_re[pol][lane], w->in.z_im[pol][lane], &v_re, &v_im);
      w_re[pol] += v_re;
      w_im[pol] += v_im;
    }
  }
  s->cross_re += w_re[1] * w_re[0] + w_im[1] * w_im[0];
  s->cross_im += w_im[1] * w_re[0] - w_re[1] * w_im[0];
  s->count++;
}

/* angle of the cross sums of this interval and the one before, in phase units, a quarter of its CORDIC angle */
static int align_angle(const sc_state_t *s)
{
  int64_t x_re = s->cross_re + s->last_cross_re;
  int64_t x_im = s->cross_im + s->last_cross_im;
  int shift = 0;
  int64_t hi = ((int64_t)1 << 19) - 1, lo = -((int64_t)1 << 19);

  while (mh_asr(x_re, shift) > hi || mh_asr(x_re, shift) < lo || mh_asr(x_im, shift) > hi || mh_asr(x_im, shift) < lo)
    shift++;
  return (int)mh_mod(mh_round(mh_model_cordic((int)mh_asr(x_re, shift), (int)mh_asr(x_im, shift)), 6), 4096);
}

/* degenerate-solution check on the 12-bit coefficients */
static int degenerate(const int *c_re, const int *c_im, int threshold)
{
  int64_t m_re[MH_NUM_ROWS], m_im[MH_NUM_ROWS];
  int64_t det_re, det_im, n_x, n_y;
  __int128 lhs, rhs;

  for (int row = 0; row < MH_NUM_ROWS; row++) {
    int64_t sum_re = 0, sum_im = 0;
    for (int tap = 0; tap < MH_NUM_TAPS; tap++) {
      sum_re += c_re[row * MH_NUM_TAPS + tap];
      sum_im += c_im[row * MH_NUM_TAPS + tap];
    }
    m_re[row] = mh_asr(sum_re, 6);
    m_im[row] = mh_asr(sum_im, 6);
  }
  det_re = m_re[0] * m_re[3] - m_im[0] * m_im[3] - (m_re[1] * m_re[2] - m_im[1] * m_im[2]);
  det_im = m_re[0] * m_im[3] + m_im[0] * m_re[3] - (m_re[1] * m_im[2] + m_im[1] * m_re[2]);
  n_x = m_re[0] * m_re[0] + m_im[0] * m_im[0] + m_re[1] * m_re[1] + m_im[1] * m_im[1];
  n_y = m_re[2] * m_re[2] + m_im[2] * m_im[2] + m_re[3] * m_re[3] + m_im[3] * m_im[3];
  lhs = ((__int128)det_re * det_re + (__int128)det_im * det_im) << 24;
  rhs = (__int128)threshold * threshold * n_x * n_y;
  return lhs < rhs;
}

static void round_taps(const int64_t *h_re, const int64_t *h_im, int *c_re, int *c_im)
{
  for (int c = 0; c < MH_NUM_COEF; c++) {
    c_re[c] = (int)mh_asr(h_re[c], STATE_FRAC);
    c_im[c] = (int)mh_asr(h_im[c], STATE_FRAC);
  }
}

/* the leak shifts the magnitude and keeps the sign */
static int64_t leak_of(int64_t h, int shift) { return h < 0 ? -mh_asr(-h, shift) : mh_asr(h, shift); }

static int mode_in_use(const sc_state_t *s, int configured)
{
  if (configured == MODE_AUTO)
    return s->dd_phase ? MODE_DD : MODE_CMA;
  return configured;
}

/* one clock t of one subcarrier; cfg is the active configuration in clock t */
static void process_clock(int sc, int t, int load, const mh_cfg_t *cfg)
{
  sc_state_t *s = &scs[sc];
  clock_t_ *now = clock_at(s, t);
  int boundary = mh_mod(t, INTERVAL) == INTERVAL - 1;
  int64_t new_re[MH_NUM_COEF], new_im[MH_NUM_COEF];
  int held = s->align == ALIGN_RUNNING && t <= s->align_end;
  int align_busy = held || s->align == ALIGN_WAITING;
  int align_idle = s->align == ALIGN_IDLE;
  int align_mode = cfg->adapt_mode[sc] != MODE_FROZEN;
  int reseed = 0;

  /* configuration of this clock */
  now->mode = cfg->adapt_mode[sc];
  now->mu_cma = cfg->mu_cma;
  now->mu_dd = cfg->mu_dd;
  now->leak_shift = cfg->leak_shift;
  now->cma_radius = cfg->cma_radius;
  now->cma_threshold = cfg->cma_threshold;
  now->cma_intervals = cfg->cma_intervals;
  now->degen_threshold = cfg->degen_threshold;
  if (now->mode != MODE_AUTO) {
    s->dd_phase = 0;
    s->good_count = 0;
  }
  now->mode_in_use = mode_in_use(s, now->mode);
  now->acquiring = now->mode_in_use == MODE_CMA || s->reseed_align;
  now->restore = s->restore_next;
  s->restore_next = 0;

  /* reseed pulse of the previous boundary reaches the counter, with any clear of this clock */
  {
    if (clear_clock[sc][mh_mod(t, CLEAR_RING)] == t)
      s->reseeds = 0;
    if (s->reseed_pulse && s->reseeds < 0xFFFF)
      s->reseeds++;
    s->reseed_pulse = 0;
  }

  /* degenerate check of this subcarrier in its slot of the interval */
  if (mh_mod(t, INTERVAL) == sc) {
    int c_re[MH_NUM_COEF], c_im[MH_NUM_COEF];
    round_taps(s->h_re, s->h_im, c_re, c_im);
    s->degenerate = degenerate(c_re, c_im, now->degen_threshold);
    s->checked_clock = t;
  }

  /* statistics of the word whose interval holds this clock */
  if (t - STATS_CLOCK >= 0)
    accumulate(s, word_at(s, t - STATS_CLOCK), clock_at(s, t - STATS_CLOCK + DISPERSION_CLOCK)->cma_radius);

  memcpy(new_re, s->h_re, sizeof new_re);
  memcpy(new_im, s->h_im, sizeof new_im);

  /* gradient update of word t - 23 */
  {
    int n = t - UPDATE_CLOCK;
    clock_t_ *sel = clock_at(s, t - 2);
    const word_t *w = word_at(s, n);
    int dd_locked = sel->mode_in_use == MODE_DD && word_at(s, t - UPDATE_CLOCK + MODE_CLOCK - LOCK_WORD)->locked;
    if (n >= 0 && w->in.valid && (sel->mode_in_use == MODE_CMA || dd_locked)) {
      int mu = sel->mode_in_use == MODE_CMA ? sel->mu_cma : sel->mu_dd;
      int leak = sel->leak_shift;
      const word_t *prev = word_at(s, n - 1);
      int64_t e_re[MH_NUM_POL], e_im[MH_NUM_POL];
      for (int pol = 0; pol < MH_NUM_POL; pol++) {
        if (sel->mode_in_use == MODE_CMA)
          cma_error(w, clock_at(s, t - UPDATE_CLOCK + RADIUS_CLOCK)->cma_radius, pol, &e_re[pol], &e_im[pol]);
        else
          dd_error(w, pol, &e_re[pol], &e_im[pol]);
      }
      for (int row = 0; row < MH_NUM_ROWS; row++) {
        int out = row / 2, in = row % 2;
        if (held && out == 1)
          continue;
        for (int tap = 0; tap < MH_NUM_TAPS; tap++) {
          int c = row * MH_NUM_TAPS + tap;
          int k = 3 - tap;
          int64_t x_re, x_im, l_re = 0, l_im = 0;
          if (k >= 0) {
            x_re = w->in.x_re[in][k];
            x_im = w->in.x_im[in][k];
          } else {
            x_re = n >= 1 ? prev->in.x_re[in][k + 8] : 0;
            x_im = n >= 1 ? prev->in.x_im[in][k + 8] : 0;
          }
          if (leak) {
            l_re = leak_of(s->h_re[c], leak + LEAK_OFFSET);
            l_im = leak_of(s->h_im[c], leak + LEAK_OFFSET);
          }
          new_re[c] = mh_sat(s->h_re[c] + mh_round(e_re[out] * x_re + e_im[out] * x_im, mu) - l_re, STATE_W);
          new_im[c] = mh_sat(s->h_im[c] + mh_round(e_im[out] * x_re - e_re[out] * x_im, mu) - l_im, STATE_W);
        }
      }
    }
  }

  /* end of a running alignment */
  if (align_mode && s->align == ALIGN_RUNNING && t == s->align_end) {
    int c, sn;
    mh_model_phasor(s->alpha, &c, &sn);
    for (int k = 2 * MH_NUM_TAPS; k < MH_NUM_COEF; k++) {
      int64_t re = s->h_re[k], im = s->h_im[k];
      new_re[k] = mh_sat(mh_round(re * c + im * sn, 10), STATE_W);
      new_im[k] = mh_sat(mh_round(im * c - re * sn, 10), STATE_W);
    }
    s->align = ALIGN_IDLE;
    s->derotated = t;
    s->restore_next = 1;
  }

  /* interval boundary */
  if (boundary) {
    int start_align = 0;
    int locked = word_at(s, t - LOCK_WORD)->locked;
    int locked_before = s->boundary_locked;
    int recent = t - s->derotated <= RECENT_DEROTATION;
    int good = locked && s->count == INTERVAL && mh_asr(s->dispersion, 11) < now->cma_threshold;

    if (s->degenerate && now->mode != MODE_FROZEN && !align_busy &&
        s->last_load < s->checked_clock && s->checked_clock > t - INTERVAL) {
      reseed = 1;
      for (int tap = 0; tap < MH_NUM_TAPS; tap++) {
        int xy = 1 * MH_NUM_TAPS + (MH_NUM_TAPS - 1 - tap), xx = 0 * MH_NUM_TAPS + (MH_NUM_TAPS - 1 - tap);
        new_re[2 * MH_NUM_TAPS + tap] = mh_sat(-s->h_re[xy], STATE_W);
        new_im[2 * MH_NUM_TAPS + tap] = mh_sat(s->h_im[xy], STATE_W);
        new_re[3 * MH_NUM_TAPS + tap] = mh_sat(s->h_re[xx], STATE_W);
        new_im[3 * MH_NUM_TAPS + tap] = mh_sat(-s->h_im[xx], STATE_W);
      }
    }

    /* the wait after a re-seed ends only with lock at this boundary and the one before */
    if (s->align == ALIGN_WAITING && t >= s->align_start && locked && locked_before)
      start_align = 1;
    if (now->mode == MODE_AUTO && !s->dd_phase) {
      int needed = now->cma_intervals ? now->cma_intervals : 1;
      s->good_count = good ? s->good_count + 1 : 0;
      if (s->good_count >= needed) {
        s->dd_phase = 1;
        s->good_count = 0;
        s->restore_next = 1;
        if (!held && s->align != ALIGN_WAITING && !reseed && !recent)
          start_align = 1;
      }
    } else if (now->mode == MODE_AUTO && s->dd_phase && failed_at(s, t)) {
      s->dd_phase = 0;
    }

    if (start_align) {
      s->align = ALIGN_RUNNING;
      s->align_end = t + ALIGN_CLOCKS;
      s->alpha = align_angle(s);
    }
    if (reseed) {
      s->align = ALIGN_WAITING;
      s->align_start = t + RESEED_WAIT;
      s->reseed_pulse = 1;
      s->restore_next = 1;
    }
    s->boundary_locked = locked;
    s->dispersion = 0;
    s->count = 0;
    s->last_cross_re = s->cross_re;
    s->last_cross_im = s->cross_im;
    s->cross_re = s->cross_im = 0;
    s->degenerate = 0;
  }

  /* a configured frozen mode cancels the alignment at the end of the clock */
  if (!align_mode)
    s->align = ALIGN_IDLE;
  if (load || !align_mode)
    s->reseed_align = 0;
  else if (reseed)
    s->reseed_align = 1;
  else if (align_idle)
    s->reseed_align = 0;

  /* a load wins over everything else in its clock */
  if (load) {
    for (int c = 0; c < MH_NUM_COEF; c++) {
      new_re[c] = (int64_t)cfg->coef_re[sc][c] * 256;
      new_im[c] = (int64_t)cfg->coef_im[sc][c] * 256;
    }
    s->dd_phase = 0;
    s->good_count = 0;
    s->align = ALIGN_IDLE;
    s->derotated = -1000;
    s->reseed_pulse = 0;
    s->last_load = t;
    s->restore_next = t > 1;
  }

  memcpy(s->h_re, new_re, sizeof new_re);
  memcpy(s->h_im, new_im, sizeof new_im);
  memcpy(now->state_re, new_re, sizeof new_re);
  memcpy(now->state_im, new_im, sizeof new_im);
  round_taps(new_re, new_im, now->coef_re, now->coef_im);
  now->reseeds = s->reseeds;
  s->clock = t;
}

void mh_adapt_taps(int word, int sc, int load, const mh_cfg_t *cfg, int *h_re, int *h_im)
{
  sc_state_t *s;

  if (sc < 0 || sc >= MH_NUM_SC)
    return;
  s = &scs[sc];

  /* clock 0 runs on the reset configuration, so the adaptation is frozen in it */
  if (s->clock < 0) {
    clock_t_ *zero = clock_at(s, 0);
    memset(zero, 0, sizeof *zero);
    zero->mode = MODE_FROZEN;
    zero->reseeds = 0;
    round_taps(s->h_re, s->h_im, zero->coef_re, zero->coef_im);
    memcpy(zero->state_re, s->h_re, sizeof s->h_re);
    memcpy(zero->state_im, s->h_im, sizeof s->h_im);
    s->clock = 0;
  }
  while (s->clock < word + 1)
    process_clock(sc, s->clock + 1, s->clock + 1 == word + 1 && load, cfg);
  round_taps(s->h_re, s->h_im, h_re, h_im);
}

int mh_adapt_acquiring(int clock, int sc)
{
  sc_state_t *s;

  if (sc < 0 || sc >= MH_NUM_SC)
    return 0;
  s = &scs[sc];
  if (clock < 0 || clock > s->clock || clock <= s->clock - CLOCK_RING)
    return -1;
  return clock_at(s, clock)->acquiring;
}

int mh_adapt_restore(int clock, int sc)
{
  sc_state_t *s;

  if (sc < 0 || sc >= MH_NUM_SC)
    return 0;
  s = &scs[sc];
  if (clock < 0 || clock > s->clock || clock <= s->clock - CLOCK_RING)
    return -1;
  return clock_at(s, clock)->restore;
}

/* a read completing in clock t sees the state after clock t - 1 */
int mh_adapt_read(int addr, int clock)
{
  int sc, rel;
  clock_t_ *c;

  if (addr >= 0x100 && addr < 0x200) {
    sc = (addr - 0x100) / 0x20;
    rel = (addr - 0x100) % 0x20;
    if (sc >= mh_regs_num_sc() || clock < 1 || clock - 1 > scs[sc].clock || clock - 1 <= scs[sc].clock - CLOCK_RING)
      return -1;
    c = clock_at(&scs[sc], clock - 1);
    if (rel == 0x04)
      return c->mode_in_use | (c->mode_in_use == MODE_CMA) << 2 | (c->mode_in_use == MODE_DD) << 3;
    if (rel == 0x14)
      return c->reseeds;
    return -1;
  }
  if (addr >= 0x800 && addr < 0xC00) {
    rel = addr - 0x800;
    sc = rel / 0x80;
    if (sc >= mh_regs_num_sc() || (rel % 0x20) / 4 >= MH_NUM_TAPS || (addr & 3))
      return -1;
    if (clock < 1 || clock - 1 > scs[sc].clock || clock - 1 <= scs[sc].clock - CLOCK_RING)
      return -1;
    c = clock_at(&scs[sc], clock - 1);
    {
      int index = ((rel % 0x80) / 0x20) * MH_NUM_TAPS + (rel % 0x20) / 4;
      return (c->coef_re[index] & 0xFFF) | (c->coef_im[index] & 0xFFF) << 16;
    }
  }
  return -1;
}

int mh_adapt_probe(const char *name, int word, int sc, int row, int tap)
{
  sc_state_t *s;
  clock_t_ *c;
  int t = word + 1;
  int index = row * MH_NUM_TAPS + tap;

  if (sc < 0 || sc >= MH_NUM_SC || row < 0 || row >= MH_NUM_ROWS || tap < 0 || tap >= MH_NUM_TAPS)
    return 0;
  s = &scs[sc];
  if (t < 0 || t > s->clock || t <= s->clock - CLOCK_RING)
    return 0;
  c = clock_at(s, t);
  if (!strcmp(name, "adapt_coef_re")) return c->coef_re[index];
  if (!strcmp(name, "adapt_coef_im")) return c->coef_im[index];
  if (!strcmp(name, "adapt_state_re")) return (int)c->state_re[index];
  if (!strcmp(name, "adapt_state_im")) return (int)c->state_im[index];
  if (!strcmp(name, "adapt_mode")) return c->mode_in_use;
  if (!strcmp(name, "adapt_reseeds")) return c->reseeds;
  if (!strcmp(name, "adapt_acquiring")) return c->acquiring;
  return 0;
}

int mh_adapt_loop_delay(void) { return UPDATE_CLOCK + 1; }

void mh_adapt_row_sums(int word, int sc, int *sum_re, int *sum_im)
{
  sc_state_t *s;
  clock_t_ *c;
  int t = word + 1;

  for (int row = 0; row < MH_NUM_ROWS; row++)
    sum_re[row] = sum_im[row] = 0;
  if (sc < 0 || sc >= MH_NUM_SC)
    return;
  s = &scs[sc];
  if (t < 0 || t > s->clock || t <= s->clock - CLOCK_RING)
    return;
  c = clock_at(s, t);
  for (int row = 0; row < MH_NUM_ROWS; row++)
    for (int tap = 0; tap < MH_NUM_TAPS; tap++) {
      sum_re[row] += c->coef_re[row * MH_NUM_TAPS + tap];
      sum_im[row] += c->coef_im[row * MH_NUM_TAPS + tap];
    }
}
