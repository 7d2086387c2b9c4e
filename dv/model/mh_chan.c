#include <math.h>
#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"

#define GLOBAL_RING 512
#define TX_RING 16384
#define PULSE_HALF 15
#define LOOK_AHEAD (PULSE_HALF + 2)
#define NUM_SCORES 4
#define MAX_EVENTS 32

typedef enum { EVENT_PHASE, EVENT_VALID, EVENT_NOISE, EVENT_RAMP, EVENT_FREQ } event_kind_t;

typedef struct {
  event_kind_t kind;
  int at;
  double value;
} event_t;

typedef struct {
  uint64_t s[4];
} rng_t;

typedef struct {
  rng_t rng;
  int word;
  int symbols_made;
  int schedule_position;
  int pilot_phase;
  uint32_t lfsr[MH_NUM_POL];
  signed char tx_i[MH_NUM_POL][TX_RING];
  signed char tx_q[MH_NUM_POL][TX_RING];
  unsigned char tx_pilot[TX_RING];
  int skew;
  int valid;
  unsigned char word_valid[TX_RING / 4];
  int noise_only;
  int pilot_runs_on;
  double gap_prob;
  double phase_offset;
  double last_phase;
  double true_phase[TX_RING];
  event_t events[MAX_EVENTS];
  int num_events;
} chan_sc_t;

typedef struct {
  double tx_phase[GLOBAL_RING][MH_SAMPLES];
  double rx_phase[GLOBAL_RING][MH_SAMPLES];
  double pol_angle[GLOBAL_RING];
  int words_made;
  rng_t rng;
  double tx_acc, lo_acc, fo_acc;
  double common_offset, ramp_rate;
  event_t events[MAX_EVENTS];
  int num_events;
} chan_global_t;

static int chan_num_sc = MH_NUM_SC;
static chan_sc_t chan[MH_NUM_SC];
static chan_global_t global;
static double pulse[2 * PULSE_HALF + 2];

static double freq_offset_hz, drift_hz, tx_linewidth, lo_linewidth, snr_db = 300.0;
static double pol_theta, pol_phi, pol_rate, tilt_db, symbol_rate = 1.8e9;

static uint64_t splitmix(uint64_t *x)
{
  uint64_t z = (*x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static void rng_seed(rng_t *r, uint64_t seed)
{
  for (int i = 0; i < 4; i++)
    r->s[i] = splitmix(&seed);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t rng_next(rng_t *r)
{
  uint64_t result = rotl(r->s[1] * 5, 7) * 9;
  uint64_t t = r->s[1] << 17;
  r->s[2] ^= r->s[0];
  r->s[3] ^= r->s[1];
  r->s[1] ^= r->s[2];
  r->s[0] ^= r->s[3];
  r->s[2] ^= t;
  r->s[3] = rotl(r->s[3], 45);
  return result;
}

static double rng_uniform(rng_t *r) { return (double)(rng_next(r) >> 11) * (1.0 / 9007199254740992.0); }

static double rng_gauss(rng_t *r)
{
  double u1 = rng_uniform(r), u2 = rng_uniform(r);
  if (u1 < 1e-300)
    u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * M_PI * u2);
}

/* raised cosine at the half-symbol offsets, pulse[k] = g(k - PULSE_HALF + 0.5) */
static void pulse_build(void)
{
  const double beta = 0.1;
  for (int k = 0; k < 2 * PULSE_HALF + 2; k++) {
    double t = (k - PULSE_HALF) + 0.5;
    double sinc = sin(M_PI * t) / (M_PI * t);
    double den = 1.0 - 4.0 * beta * beta * t * t;
    pulse[k] = fabs(den) < 1e-12 ? M_PI / 4.0 * sinc : sinc * cos(M_PI * beta * t) / den;
  }
}

static int lfsr_bit(uint32_t *s)
{
  int b = ((*s >> 14) ^ (*s >> 13)) & 1;
  *s = ((*s << 1) | (uint32_t)b) & 0x7FFF;
  return b;
}

/*
 * Word validity is drawn with the word's first symbol. A source that pauses over a
 * gap takes the symbols of invalid words off its schedule, so it sends no pilot
 * there and its later pilots come correspondingly later. A source that runs on
 * loses the symbols of the gap and keeps its schedule, so its pilots in the gap
 * are strobed with valid low and step the sequence.
 */
static void make_symbol(chan_sc_t *c)
{
  int s = c->symbols_made++;
  int slot = s % TX_RING;
  int word_slot = (s / 4) % (TX_RING / 4);
  int on_schedule, pilot;

  if (s % 4 == 0) {
    for (int e = 0; e < c->num_events; e++)
      if (c->events[e].kind == EVENT_VALID && c->events[e].at == s / 4)
        c->valid = c->events[e].value != 0.0;
    c->word_valid[word_slot] = c->valid && !(c->gap_prob > 0.0 && rng_uniform(&c->rng) < c->gap_prob);
  }

  on_schedule = c->pilot_runs_on || c->word_valid[word_slot];
  pilot = on_schedule && c->schedule_position % 64 == c->pilot_phase;
  if (on_schedule)
    c->schedule_position++;
  c->tx_pilot[slot] = (unsigned char)pilot;

  for (int pol = 0; pol < MH_NUM_POL; pol++) {
    if (pilot) {
      c->tx_i[pol][slot] = lfsr_bit(&c->lfsr[pol]) ? -3 : 3;
      c->tx_q[pol][slot] = lfsr_bit(&c->lfsr[pol]) ? -3 : 3;
    } else {
      uint64_t bits = rng_next(&c->rng) >> 60;
      c->tx_i[pol][slot] = (signed char)(2 * (int)(bits & 3) - 3);
      c->tx_q[pol][slot] = (signed char)(2 * (int)((bits >> 2) & 3) - 3);
    }
  }
}

static double wrap(double p)
{
  return p - 2.0 * M_PI * floor((p + M_PI) / (2.0 * M_PI));
}

/* common processes: transmit laser, local oscillator with frequency offset, polarization */
static void make_global_word(void)
{
  int word = global.words_made++;
  int slot = word % GLOBAL_RING;
  double ts = 1.0 / (2.0 * symbol_rate);

  for (int k = 0; k < MH_SAMPLES; k++) {
    double symbol = 4.0 * word + k / 2.0;
    double freq;

    if (k % 2 == 0)
      for (int e = 0; e < global.num_events; e++) {
        event_t *ev = &global.events[e];
        if (ev->at != 4 * word + k / 2)
          continue;
        if (ev->kind == EVENT_PHASE)
          global.common_offset = wrap(global.common_offset + ev->value);
        else if (ev->kind == EVENT_RAMP)
          global.ramp_rate = ev->value;
        else if (ev->kind == EVENT_FREQ)
          freq_offset_hz = ev->value;
      }
    freq = freq_offset_hz + drift_hz * symbol;
    global.tx_phase[slot][k] = global.tx_acc;
    global.rx_phase[slot][k] = wrap(global.lo_acc + global.fo_acc + global.common_offset);
    if (tx_linewidth > 0.0)
      global.tx_acc += sqrt(2.0 * M_PI * tx_linewidth * ts) * rng_gauss(&global.rng);
    if (lo_linewidth > 0.0)
      global.lo_acc += sqrt(2.0 * M_PI * lo_linewidth * ts) * rng_gauss(&global.rng);
    global.fo_acc = wrap(global.fo_acc + 2.0 * M_PI * freq * ts + global.ramp_rate / 2.0);
  }
  global.tx_acc = wrap(global.tx_acc);
  global.lo_acc = wrap(global.lo_acc);
  global.pol_angle[slot] = pol_theta + pol_rate * 4.0 * word;
}

static double tx_phase_at(int sample)
{
  if (sample < 0)
    return 0.0;
  return global.tx_phase[(sample / MH_SAMPLES) % GLOBAL_RING][sample % MH_SAMPLES];
}

void mh_chan_init(int num_sc, int seed)
{
  uint64_t x = (uint64_t)(uint32_t)seed * 0x100000001ull + 12345;

  chan_num_sc = num_sc < 1 ? 1 : (num_sc > MH_NUM_SC ? MH_NUM_SC : num_sc);
  freq_offset_hz = drift_hz = tx_linewidth = lo_linewidth = 0.0;
  snr_db = 300.0;
  pol_theta = pol_phi = pol_rate = tilt_db = 0.0;
  symbol_rate = 1.8e9;
  pulse_build();

  memset(&global, 0, sizeof global);
  rng_seed(&global.rng, splitmix(&x));
  memset(chan, 0, sizeof chan);
  for (int sc = 0; sc < MH_NUM_SC; sc++) {
    chan_sc_t *c = &chan[sc];
    rng_seed(&c->rng, splitmix(&x));
    c->pilot_phase = (int)(rng_next(&c->rng) % 64);
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      do
        c->lfsr[pol] = (uint32_t)(rng_next(&c->rng) & 0x7FFF);
      while (c->lfsr[pol] == 0);
    c->valid = 1;
  }
}

void mh_chan_set(const char *name, double value)
{
  if (!strcmp(name, "freq_offset_hz")) freq_offset_hz = value;
  else if (!strcmp(name, "drift_hz_per_symbol")) drift_hz = value;
  else if (!strcmp(name, "linewidth_hz")) tx_linewidth = lo_linewidth = value;
  else if (!strcmp(name, "tx_linewidth_hz")) tx_linewidth = value;
  else if (!strcmp(name, "lo_linewidth_hz")) lo_linewidth = value;
  else if (!strcmp(name, "snr_db")) snr_db = value;
  else if (!strcmp(name, "pol_theta")) pol_theta = value;
  else if (!strcmp(name, "pol_phi")) pol_phi = value;
  else if (!strcmp(name, "pol_rate")) pol_rate = value;
  else if (!strcmp(name, "tilt_db")) tilt_db = value;
  else if (!strcmp(name, "symbol_rate")) symbol_rate = value;
  else if (!strcmp(name, "phase_offset_rad")) global.common_offset = wrap(value);
  else if (!strcmp(name, "phase_ramp_rad")) global.ramp_rate = value;
}

void mh_chan_set_sc(int sc, const char *name, double value)
{
  chan_sc_t *c;

  if (sc < 0 || sc >= MH_NUM_SC)
    return;
  c = &chan[sc];
  if (!strcmp(name, "skew_symbols")) c->skew = (int)lround(value);
  else if (!strcmp(name, "valid")) {
    c->valid = value != 0.0;
    for (int w = c->word; w < (c->symbols_made + 3) / 4; w++)
      c->word_valid[w % (TX_RING / 4)] = c->valid;
  }
  else if (!strcmp(name, "noise_only")) c->noise_only = value != 0.0;
  else if (!strcmp(name, "valid_gap_prob")) c->gap_prob = value;
  else if (!strcmp(name, "pilot_runs_on")) c->pilot_runs_on = value != 0.0;
  else if (!strcmp(name, "slip")) c->phase_offset = wrap(c->phase_offset + lround(value) * M_PI / 2.0);
  else if (!strcmp(name, "quadrant")) c->phase_offset = wrap(lround(value) * M_PI / 2.0);
  else if (!strcmp(name, "phase_offset_rad")) c->phase_offset = wrap(value);
  else if (!strcmp(name, "pilot_phase")) c->pilot_phase = (int)mh_mod(lround(value), 64);
  else if (!strcmp(name, "lfsr_x") && ((int)value & 0x7FFF)) c->lfsr[0] = (uint32_t)value & 0x7FFF;
  else if (!strcmp(name, "lfsr_y") && ((int)value & 0x7FFF)) c->lfsr[1] = (uint32_t)value & 0x7FFF;
}

void mh_chan_schedule(int sc, const char *name, int at, double value)
{
  event_t *list;
  int *count;
  event_t ev;

  if (sc >= MH_NUM_SC)
    return;
  list = sc < 0 ? global.events : chan[sc].events;
  count = sc < 0 ? &global.num_events : &chan[sc].num_events;
  ev.at = at;
  ev.value = value;
  if (!strcmp(name, "slip")) {
    ev.kind = EVENT_PHASE;
    ev.value = lround(value) * M_PI / 2.0;
  } else if (!strcmp(name, "phase_step_rad")) ev.kind = EVENT_PHASE;
  else if (sc >= 0 && !strcmp(name, "valid")) ev.kind = EVENT_VALID;
  else if (sc >= 0 && !strcmp(name, "noise_only")) ev.kind = EVENT_NOISE;
  else if (sc < 0 && !strcmp(name, "phase_ramp_rad")) ev.kind = EVENT_RAMP;
  else if (sc < 0 && !strcmp(name, "freq_offset_hz")) ev.kind = EVENT_FREQ;
  else
    return;
  if (*count < MAX_EVENTS)
    list[(*count)++] = ev;
}

/* phase steps of one subcarrier up to and including a symbol */
static double event_phase(const chan_sc_t *c, int symbol)
{
  double phase = c->phase_offset;
  for (int e = 0; e < c->num_events; e++)
    if (c->events[e].kind == EVENT_PHASE && c->events[e].at <= symbol)
      phase += c->events[e].value;
  return phase;
}

static double tilt_gain(int sc)
{
  double db = chan_num_sc > 1 ? tilt_db * ((double)sc / (chan_num_sc - 1) - 0.5) : 0.0;
  return pow(10.0, db / 20.0);
}

void mh_chan_word(int sc, int *valid, int *pilot, int *in_i, int *in_q)
{
  chan_sc_t *c;
  int word, slot;
  double gain, sigma, angle, phi;

  if (sc < 0 || sc >= MH_NUM_SC) {
    *valid = 0;
    *pilot = 0;
    memset(in_i, 0, 16 * sizeof(int));
    memset(in_q, 0, 16 * sizeof(int));
    return;
  }
  c = &chan[sc];
  word = c->word++;
  for (int e = 0; e < c->num_events; e++) {
    event_t *ev = &c->events[e];
    if (ev->at != word)
      continue;
    if (ev->kind == EVENT_NOISE)
      c->noise_only = ev->value != 0.0;
  }
  while (global.words_made <= word)
    make_global_word();
  while (c->symbols_made < 4 * word + 4 + LOOK_AHEAD)
    make_symbol(c);
  slot = word % GLOBAL_RING;
  gain = tilt_gain(sc);
  sigma = snr_db >= 200.0 ? 0.0 : sqrt(10.0 / pow(10.0, snr_db / 10.0) / 2.0);
  angle = global.pol_angle[slot];
  phi = pol_phi;

  *pilot = 0;
  for (int lane = 0; lane < MH_NUM_LANES; lane++)
    if (c->tx_pilot[(4 * word + lane) % TX_RING])
      *pilot |= 1 << lane;

  for (int k = 0; k < MH_SAMPLES; k++) {
    int sample = MH_SAMPLES * word + k;
    double sig_re[MH_NUM_POL], sig_im[MH_NUM_POL];
    double phase = tx_phase_at(sample - 2 * c->skew) + global.rx_phase[slot][k] + event_phase(c, sample / 2);
    double cp = cos(phase), sp = sin(phase);
    double out_re[MH_NUM_POL], out_im[MH_NUM_POL];

    for (int pol = 0; pol < MH_NUM_POL; pol++) {
      double re = 0.0, im = 0.0;
      if (c->noise_only) {
        re = sqrt(5.0) * rng_gauss(&c->rng);
        im = sqrt(5.0) * rng_gauss(&c->rng);
      } else if (k % 2 == 0) {
        int slot_tx = (sample / 2) % TX_RING;
        re = c->tx_i[pol][slot_tx];
        im = c->tx_q[pol][slot_tx];
      } else {
        int center = sample / 2;
        for (int t = -PULSE_HALF; t <= PULSE_HALF; t++) {
          int symbol = center - t;
          double g = pulse[t + PULSE_HALF];
          if (symbol < 0)
            continue;
          re += g * c->tx_i[pol][symbol % TX_RING];
          im += g * c->tx_q[pol][symbol % TX_RING];
        }
      }
      sig_re[pol] = re * cp - im * sp;
      sig_im[pol] = re * sp + im * cp;
    }

    {
      double ct = cos(angle), st = sin(angle), cf = cos(phi), sf = sin(phi);
      out_re[0] = ct * (cf * sig_re[0] - sf * sig_im[0]) - st * sig_re[1];
      out_im[0] = ct * (cf * sig_im[0] + sf * sig_re[0]) - st * sig_im[1];
      out_re[1] = st * sig_re[0] + ct * (cf * sig_re[1] + sf * sig_im[1]);
      out_im[1] = st * sig_im[0] + ct * (cf * sig_im[1] - sf * sig_re[1]);
    }

    for (int pol = 0; pol < MH_NUM_POL; pol++) {
      double re = gain * out_re[pol], im = gain * out_im[pol];
      if (sigma > 0.0) {
        re += sigma * rng_gauss(&c->rng);
        im += sigma * rng_gauss(&c->rng);
      }
      in_i[pol * 8 + k] = (int)mh_sat(llround(64.0 * re), 10);
      in_q[pol * 8 + k] = (int)mh_sat(llround(64.0 * im), 10);
    }
    if (k % 2 == 0)
      c->true_phase[(sample / 2) % TX_RING] = wrap(phase);
    if (k == 0)
      c->last_phase = wrap(phase);
  }

  *valid = c->word_valid[word % (TX_RING / 4)];
}

int mh_chan_noise_only(int sc)
{
  return sc >= 0 && sc < MH_NUM_SC && chan[sc].noise_only;
}

void mh_chan_taps(int sc, int *coef_re, int *coef_im)
{
  int latest = global.words_made > 0 ? global.words_made - 1 : 0;
  double angle = global.words_made > 0 ? global.pol_angle[latest % GLOBAL_RING] : pol_theta;
  double g = 1024.0 / tilt_gain(sc < 0 ? 0 : sc);
  double ct = cos(angle), st = sin(angle), cf = cos(pol_phi), sf = sin(pol_phi);
  double re[4] = {ct * cf, st, -st, ct * cf};
  double im[4] = {-ct * sf, 0.0, 0.0, ct * sf};

  memset(coef_re, 0, MH_NUM_COEF * sizeof(int));
  memset(coef_im, 0, MH_NUM_COEF * sizeof(int));
  for (int row = 0; row < MH_NUM_ROWS; row++) {
    coef_re[row * MH_NUM_TAPS + 3] = (int)mh_sat(llround(g * re[row]), 12);
    coef_im[row * MH_NUM_TAPS + 3] = (int)mh_sat(llround(g * im[row]), 12);
  }
}

double mh_chan_true_phase(int sc, int pol)
{
  (void)pol;
  if (sc < 0 || sc >= MH_NUM_SC)
    return 0.0;
  return chan[sc].last_phase;
}

double mh_chan_true_phase_at(int sc, int symbol)
{
  chan_sc_t *c;

  if (sc < 0 || sc >= MH_NUM_SC || symbol < 0)
    return 0.0;
  c = &chan[sc];
  if (symbol >= 4 * c->word || symbol < 4 * c->word - TX_RING + 64)
    return 0.0;
  return c->true_phase[symbol % TX_RING];
}

int mh_chan_tx_symbol(int sc, int pol, int symbol, int *level_i, int *level_q)
{
  chan_sc_t *c;

  if (sc < 0 || sc >= MH_NUM_SC || pol < 0 || pol > 1 || symbol < 0)
    return 0;
  c = &chan[sc];
  if (symbol >= c->symbols_made || symbol < c->symbols_made - TX_RING + 64)
    return 0;
  *level_i = c->tx_i[pol][symbol % TX_RING];
  *level_q = c->tx_q[pol][symbol % TX_RING];
  return 1;
}

typedef struct {
  double symbols, sym_err, bit_err;
  int absolute;
  int segment;
  double seg_sym[4], seg_bit[4];
} score_t;

static score_t scores[NUM_SCORES][MH_NUM_SC][MH_NUM_POL];

static int gray_of_level(int level) { return level == -3 ? 0 : (level == -1 ? 1 : (level == 1 ? 3 : 2)); }

static void score_flush(score_t *sc, double *sym_err, double *bit_err)
{
  int best = 0;
  for (int k = 1; k < (sc->absolute ? 1 : 4); k++)
    if (sc->seg_sym[k] < sc->seg_sym[best])
      best = k;
  *sym_err += sc->seg_sym[best];
  *bit_err += sc->seg_bit[best];
}

void mh_score_reset(int id)
{
  id &= NUM_SCORES - 1;
  memset(scores[id], 0, sizeof scores[id]);
  for (int sc = 0; sc < MH_NUM_SC; sc++)
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      scores[id][sc][pol].segment = -1;
}

void mh_score_absolute(int id, int absolute)
{
  id &= NUM_SCORES - 1;
  for (int sc = 0; sc < MH_NUM_SC; sc++)
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      scores[id][sc][pol].absolute = absolute;
}

void mh_score_word(int id, int word, const int *skew, const int *out_valid, const int *out_hard)
{
  id &= NUM_SCORES - 1;
  for (int sc = 0; sc < chan_num_sc; sc++)
    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      int symbol = 4 * word + lane - (skew ? skew[sc] : 0);
      if (!((out_valid[sc] >> lane) & 1))
        continue;
      for (int pol = 0; pol < MH_NUM_POL; pol++) {
        score_t *score = &scores[id][sc][pol];
        int li, lq;
        int hard = out_hard[sc * 8 + pol * 4 + lane] & 0xF;
        if (!mh_chan_tx_symbol(sc, pol, symbol, &li, &lq))
          continue;
        if (symbol / 64 != score->segment) {
          if (score->segment >= 0)
            score_flush(score, &score->sym_err, &score->bit_err);
          memset(score->seg_sym, 0, sizeof score->seg_sym);
          memset(score->seg_bit, 0, sizeof score->seg_bit);
          score->segment = symbol / 64;
        }
        score->symbols += 1.0;
        for (int k = 0; k < 4; k++) {
          int expect = (gray_of_level(li) << 2) | gray_of_level(lq);
          int diff = hard ^ expect;
          int t = li;
          li = -lq;
          lq = t;
          if (diff) {
            score->seg_sym[k] += 1.0;
            score->seg_bit[k] += __builtin_popcount((unsigned)diff);
          }
        }
      }
    }
}

void mh_score_result(int id, int sc, double *symbols, double *symbol_errors, double *bit_errors)
{
  id &= NUM_SCORES - 1;
  *symbols = *symbol_errors = *bit_errors = 0.0;
  if (sc < 0 || sc >= MH_NUM_SC)
    return;
  for (int pol = 0; pol < MH_NUM_POL; pol++) {
    score_t *score = &scores[id][sc][pol];
    *symbols += score->symbols;
    *symbol_errors += score->sym_err;
    *bit_errors += score->bit_err;
    if (score->segment >= 0)
      score_flush(score, symbol_errors, bit_errors);
  }
}
