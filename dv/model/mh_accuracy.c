#include <complex.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"
#include "mh_adapt.h"

#define NUM_SC 8
#define WARMUP_WORDS 9000
#define ADAPT_WARMUP_WORDS 65536
#define RUN_WORDS (1 << 20)
#define SEARCH_WORDS 16384
#define TARGET_BER 1e-2
#define BER_TOLERANCE 0.10
#define SLIP_LIMIT_SYMBOLS 64
#define SLIP_LIMIT_COUNT 1
#define HYSTERESIS (3.0 * M_PI / 8.0)
#define SKEW_STEP 3
#define POL_THETA 0.6
#define POL_PHI 0.9
#define SC_CFG_AUTOMATIC (3 << 16)

typedef struct {
  int estimate;
  int output;
  int run_start;
  int events, corrected, late, uncorrected, longest;
} slip_track_t;

typedef struct {
  double ber[2];
  double symbols;
  int slip_counter[NUM_SC];
  slip_track_t track[NUM_SC][MH_NUM_POL];
  double crosstalk[2][NUM_SC];
  int mode[NUM_SC];
  int reseeds[2][NUM_SC];
  int swapped[2][NUM_SC];
} run_t;

static int adaptive;
static int skew_reg[NUM_SC];
static int num_overrides, override_addr[64], override_data[64];

static double wrap(double p) { return p - 2.0 * M_PI * floor((p + M_PI) / (2.0 * M_PI)); }

static int nearest_quadrant(double e) { return (int)mh_mod(lround(e / (M_PI / 2.0)), 4); }

/*
 * Every impairment of the channel model, with the channel's fixed taps or, when
 * adaptive, identity taps in automatic mode. The channel delays the transmit-laser
 * phase of subcarrier k by 3k symbols, and the skew registers delay it back by
 * 21 - 3k so that every subcarrier sees the same laser phase.
 */
static void setup(double snr_db, int seed)
{
  mh_chan_init(NUM_SC, seed);
  mh_chan_set("linewidth_hz", 150e3);
  mh_chan_set("freq_offset_hz", 40e6);
  mh_chan_set("drift_hz_per_symbol", 2.0);
  mh_chan_set("pol_theta", POL_THETA);
  mh_chan_set("pol_phi", POL_PHI);
  mh_chan_set("tilt_db", 3.0);
  mh_chan_set("snr_db", snr_db);

  mh_model_init(NUM_SC);
  for (int sc = 0; sc < NUM_SC; sc++) {
    int re[MH_NUM_COEF], im[MH_NUM_COEF];
    mh_chan_set_sc(sc, "skew_symbols", SKEW_STEP * sc);
    skew_reg[sc] = SKEW_STEP * (NUM_SC - 1 - sc);
    mh_model_shadow_write(0x100 + 0x20 * sc, 0x2000 | skew_reg[sc] | (adaptive ? SC_CFG_AUTOMATIC : 0), 0xF);
    if (adaptive)
      continue;
    mh_chan_taps(sc, re, im);
    for (int c = 0; c < MH_NUM_COEF; c++)
      mh_model_shadow_write(0x400 + 0x80 * sc + 0x20 * (c / 7) + 4 * (c % 7), (re[c] & 0xFFF) | ((im[c] & 0xFFF) << 16),
                            0xF);
  }
  for (int k = 0; k < num_overrides; k++)
    mh_model_shadow_write(override_addr[k], override_data[k], 0xF);
  mh_model_datapath_reset();
  mh_double_init(NUM_SC);
}

static void track_close(slip_track_t *t, int symbol)
{
  int length = symbol - t->run_start;

  t->corrected++;
  t->late += length > SLIP_LIMIT_SYMBOLS;
  if (length > t->longest)
    t->longest = length;
  t->run_start = -1;
}

/*
 * e_estimate is the channel phase of z less the phase sent to mh_slice, e_output
 * also less the quadrant correction. A quadrant changes only once its error has
 * moved more than 67.5 degrees from the held one, so noise does not count as slips.
 * A run of output symbols in a wrong quadrant is one slip of the output. It ends,
 * corrected, as soon as the output error is back within 45 degrees, because a pilot
 * can correct one slip while the estimate is already moving into the next. It is
 * late when it ends after more than 64 symbols and uncorrected when it is still
 * open at the end.
 */
static void track_symbol(slip_track_t *t, int symbol, double e_estimate, double e_output)
{
  if (t->estimate < 0) {
    t->estimate = nearest_quadrant(e_estimate);
    t->output = nearest_quadrant(e_output);
    t->run_start = t->output ? symbol : -1;
    return;
  }
  if (fabs(wrap(e_estimate - t->estimate * M_PI / 2.0)) > HYSTERESIS) {
    t->estimate = nearest_quadrant(e_estimate);
    t->events++;
  }
  if (t->output && !nearest_quadrant(e_output)) {
    t->output = 0;
    track_close(t, symbol);
  } else if (fabs(wrap(e_output - t->output * M_PI / 2.0)) > HYSTERESIS) {
    int was = t->output;
    t->output = nearest_quadrant(e_output);
    if (!was && t->output)
      t->run_start = symbol;
  }
}

/*
 * Gain of the equalizer's row sums times the channel's Jones matrix
 * [[cos(t) e^(j p), -sin(t)], [sin(t), cos(t) e^(-j p)]], output row by input column.
 */
static void channel_gain(const double complex *row_sum, double complex *g)
{
  double complex j[4] = {cos(POL_THETA) * cexp(I * POL_PHI), -sin(POL_THETA), sin(POL_THETA),
                         cos(POL_THETA) * cexp(-I * POL_PHI)};

  for (int out = 0; out < 2; out++)
    for (int in = 0; in < 2; in++)
      g[out * 2 + in] = row_sum[out * 2] * j[in] + row_sum[out * 2 + 1] * j[2 + in];
}

static double crosstalk(const double complex *row_sum)
{
  double complex g[4];
  double power[4], ratio;

  channel_gain(row_sum, g);
  for (int k = 0; k < 4; k++)
    power[k] = creal(g[k] * conj(g[k]));
  ratio = (power[1] + power[2]) / (power[0] + power[3] + 1e-12);
  return ratio > 1.0 ? (power[0] + power[3]) / (power[1] + power[2] + 1e-12) : ratio;
}

/* phase that the fixed-point equalizer of word adds to each output polarization */
static void row_phase(int word, int sc, double *phase)
{
  int sum_re[MH_NUM_ROWS], sum_im[MH_NUM_ROWS];
  double complex row_sum[MH_NUM_ROWS], g[4];

  mh_adapt_row_sums(word, sc, sum_re, sum_im);
  for (int row = 0; row < MH_NUM_ROWS; row++)
    row_sum[row] = (sum_re[row] + I * sum_im[row]) / 1024.0;
  channel_gain(row_sum, g);
  if (creal(g[1] * conj(g[1]) + g[2] * conj(g[2])) > creal(g[0] * conj(g[0]) + g[3] * conj(g[3]))) {
    phase[0] = carg(g[1]);
    phase[1] = carg(g[2]);
  } else {
    phase[0] = carg(g[0]);
    phase[1] = carg(g[3]);
  }
}

/* Blind equalization can exchange the polarizations, so words are also scored with X and Y swapped. */
static void score_both(int id, int word, const int *valid, const int *hard)
{
  int swapped[64];

  mh_score_word(id, word, skew_reg, valid, hard);
  for (int sc = 0; sc < NUM_SC; sc++)
    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      swapped[sc * 8 + lane] = hard[sc * 8 + 4 + lane];
      swapped[sc * 8 + 4 + lane] = hard[sc * 8 + lane];
    }
  mh_score_word(id + 2, word, skew_reg, valid, swapped);
}

static int inject_slips;

static void run(double snr_db, int words, int with_fixed, int seed, run_t *result)
{
  int warmup = adaptive ? ADAPT_WARMUP_WORDS : WARMUP_WORDS;
  int valid[NUM_SC], pilot[NUM_SC], in_i[NUM_SC * 16], in_q[NUM_SC * 16];
  int out_valid[NUM_SC], out_pilot[NUM_SC], out_i[64], out_q[64], out_hard[64], locked, freq;
  int d_valid[NUM_SC], d_pilot[NUM_SC], d_i[64], d_q[64], d_hard[64], d_locked;
  int phase[32], kc[16], kc_before[16];
  int nco[64][MH_NUM_LANES];
  double d_freq, gain_phase[MH_NUM_POL];

  memset(result, 0, sizeof *result);
  memset(kc_before, 0, sizeof kc_before);
  for (int sc = 0; sc < NUM_SC; sc++)
    for (int pol = 0; pol < MH_NUM_POL; pol++) {
      result->track[sc][pol].estimate = -1;
      result->track[sc][pol].run_start = -1;
    }
  setup(snr_db, seed);
  if (inject_slips) {
    mh_chan_schedule(2, "slip", 4 * (warmup + 1000) + 1, 1);
    mh_chan_schedule(5, "slip", 4 * (warmup + 2000) + 2, 2);
    mh_chan_schedule(5, "slip", 4 * (warmup + 2500) + 3, -2);
  }
  for (int id = 0; id < 4; id++) {
    mh_score_reset(id);
    mh_score_absolute(id, 1);
  }

  for (int n = 0; n < warmup + words + MH_MODEL_LAG; n++) {
    int w = n - MH_MODEL_LAG;

    for (int sc = 0; sc < NUM_SC; sc++)
      mh_chan_word(sc, &valid[sc], &pilot[sc], in_i + 16 * sc, in_q + 16 * sc);
    mh_double_step(valid, pilot, in_i, in_q, d_valid, d_pilot, d_i, d_q, d_hard, &d_locked, &d_freq);
    if (w >= warmup)
      score_both(1, w, d_valid, d_hard);
    if (!with_fixed)
      continue;

    mh_model_step(valid, pilot, in_i, in_q, out_valid, out_pilot, out_i, out_q, out_hard, &locked, &freq);
    if (n >= 11)
      for (int lane = 0; lane < MH_NUM_LANES; lane++)
        nco[(n - 11) % 64][lane] = mh_model_probe("nco_phase", n - 11, 0, 0, lane);
    if (w < 0)
      continue;
    mh_model_output_state(w, phase, kc);
    if (w >= warmup) {
      score_both(0, w, out_valid, out_hard);
      for (int sc = 0; sc < NUM_SC; sc++) {
        int pilot_lane = -1;
        for (int lane = 0; lane < MH_NUM_LANES && pilot_lane < 0; lane++)
          if ((out_valid[sc] & out_pilot[sc]) >> lane & 1)
            pilot_lane = lane;
        for (int lane = 0; lane < MH_NUM_LANES; lane++) {
          int symbol = 4 * w + lane - skew_reg[sc];
          double theta;
          if (!((out_valid[sc] >> lane) & 1) || symbol < 0)
            continue;
          theta = mh_chan_true_phase_at(sc, symbol) - 2.0 * M_PI * nco[(symbol >> 2) % 64][symbol & 3] / 4096.0;
          theta -= 2.0 * M_PI * phase[sc * 4 + lane] / 4096.0;
          if (adaptive)
            row_phase(symbol >> 2, sc, gain_phase);
          for (int pol = 0; pol < MH_NUM_POL; pol++) {
            int k = pilot_lane >= 0 && lane >= pilot_lane ? kc[sc * 2 + pol] : kc_before[sc * 2 + pol];
            double e = theta + (adaptive ? gain_phase[pol] : 0.0);
            track_symbol(&result->track[sc][pol], symbol, e, e - k * M_PI / 2.0);
          }
        }
      }
    }
    memcpy(kc_before, kc, sizeof kc);
  }

  for (int sc = 0; sc < NUM_SC && with_fixed; sc++) {
    int last = warmup + words - 1, sum_re[MH_NUM_ROWS], sum_im[MH_NUM_ROWS];
    double complex row_sum[MH_NUM_ROWS], h[MH_NUM_COEF];
    mh_adapt_row_sums(last, sc, sum_re, sum_im);
    for (int row = 0; row < MH_NUM_ROWS; row++)
      row_sum[row] = (sum_re[row] + I * sum_im[row]) / 1024.0;
    result->crosstalk[0][sc] = crosstalk(row_sum);
    mh_dadapt_taps(sc, h);
    for (int row = 0; row < MH_NUM_ROWS; row++) {
      row_sum[row] = 0.0;
      for (int tap = 0; tap < MH_NUM_TAPS; tap++)
        row_sum[row] += h[row * MH_NUM_TAPS + tap];
    }
    result->crosstalk[1][sc] = crosstalk(row_sum);
    result->mode[sc] = mh_adapt_probe("adapt_mode", last, sc, 0, 0);
    result->reseeds[0][sc] = mh_adapt_probe("adapt_reseeds", last, sc, 0, 0);
    result->reseeds[1][sc] = mh_dadapt_reseeds(sc);
  }
  for (int sc = 0; sc < NUM_SC; sc++) {
    double s, e, b;
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      if (with_fixed && result->track[sc][pol].run_start >= 0)
        result->track[sc][pol].uncorrected++;
    result->slip_counter[sc] = with_fixed ? mh_model_probe("slips", warmup + words - 1, sc, 0, 0) : 0;
    for (int chain = 0; chain < 2; chain++) {
      double s2, e2, b2;
      mh_score_result(chain, sc, &s, &e, &b);
      mh_score_result(chain + 2, sc, &s2, &e2, &b2);
      result->swapped[chain][sc] = b2 < b;
      result->ber[chain] += b2 < b ? b2 : b;
    }
    result->symbols += s;
  }
  for (int k = 0; k < 2; k++)
    result->ber[k] = result->symbols > 0 ? result->ber[k] / (4.0 * result->symbols) : 1.0;
}

/* bisection on Es/N0 for the double-precision BER, which falls with the SNR */
static double find_snr(int seed)
{
  double low = 10.0, high = 20.0;
  run_t r;

  while (high - low > 0.01) {
    double mid = 0.5 * (low + high);
    run(mid, SEARCH_WORDS, 0, seed, &r);
    printf("  Es/N0 %.3f dB: double-precision BER %.4e\n", mid, r.ber[1]);
    fflush(stdout);
    if (r.ber[1] > TARGET_BER)
      low = mid;
    else
      high = mid;
  }
  return 0.5 * (low + high);
}

/* one run of both chains at an Es/N0, searched for when snr is 0; returns the failures */
static int part(int words, double snr, int seed)
{
  int failures = 0, uncorrected = 0, longest = 0, events = 0, corrected = 0, late = 0;
  double ratio;
  run_t r;

  printf("\n%s, %d warm-up words\n",
         adaptive ? "adaptation from identity taps, automatic mode on every subcarrier" : "fixed taps from the channel",
         adaptive ? ADAPT_WARMUP_WORDS : WARMUP_WORDS);
  if (snr <= 0.0) {
    printf("search for the Es/N0 of double-precision BER %.0e over %d words\n", TARGET_BER, SEARCH_WORDS);
    snr = find_snr(seed);
  }
  printf("Es/N0 %.2f dB, %d words (%d symbols per subcarrier and polarization)\n", snr, words, 4 * words);
  fflush(stdout);
  run(snr, words, 1, seed, &r);

  ratio = r.ber[0] / r.ber[1];
  printf("BER fixed %.4e double %.4e ratio %.4f (limit 1 +- %.2f)\n", r.ber[0], r.ber[1], ratio, BER_TOLERANCE);
  if (adaptive) {
    printf("  sc  mode  crosstalk fixed  crosstalk double  re-seeds fixed  re-seeds double  X and Y exchanged\n");
    for (int sc = 0; sc < NUM_SC; sc++)
      printf("  %2d  %4d  %15.4f  %16.4f  %14d  %15d  %9s %-7s\n", sc, r.mode[sc], r.crosstalk[0][sc],
             r.crosstalk[1][sc], r.reseeds[0][sc], r.reseeds[1][sc], r.swapped[0][sc] ? "fixed" : "",
             r.swapped[1][sc] ? "double" : "");
  }
  printf("  sc  pol  slips against true phase  corrected  late  uncorrected  longest run  slip counter\n");
  for (int sc = 0; sc < NUM_SC; sc++)
    for (int pol = 0; pol < MH_NUM_POL; pol++) {
      slip_track_t *t = &r.track[sc][pol];
      printf("  %2d  %3s  %24d  %9d  %4d  %11d  %11d  %12d\n", sc, pol ? "Y" : "X", t->events, t->corrected, t->late,
             t->uncorrected, t->longest, r.slip_counter[sc]);
      events += t->events;
      corrected += t->corrected;
      late += t->late;
      uncorrected += t->uncorrected;
      if (t->longest > longest)
        longest = t->longest;
      if (t->uncorrected > SLIP_LIMIT_COUNT) {
        printf("FAIL sc %d pol %d: %d uncorrected slips, at most %d allowed\n", sc, pol, t->uncorrected,
               SLIP_LIMIT_COUNT);
        failures++;
      }
    }
  printf("slips %d, corrected %d, corrected late %d, uncorrected %d, longest wrong-quadrant run %d symbols\n", events,
         corrected, late, uncorrected, longest);
  if (late) {
    printf("FAIL %d slips corrected after more than %d symbols\n", late, SLIP_LIMIT_SYMBOLS);
    failures++;
  }
  if (fabs(ratio - 1.0) > BER_TOLERANCE) {
    printf("FAIL fixed-point BER not within %.0f%% of double precision\n", 100.0 * BER_TOLERANCE);
    failures++;
  }
  return failures;
}

/*
 * mh_accuracy [WORDS [ES_N0_DB [SEED [INJECT [PARTS [ADDR=VALUE ...]]]]]]: an Es/N0 of 0
 * searches for it in each part, INJECT 1 adds three channel slips, PARTS is 1 for
 * fixed taps, 2 for adaptation and 3 (the default) for both, and ADDR=VALUE writes a
 * register after the setup of every run.
 */
int main(int argc, char **argv)
{
  int words = argc > 1 ? atoi(argv[1]) : RUN_WORDS;
  double snr = argc > 2 ? atof(argv[2]) : 0.0;
  int seed = argc > 3 ? atoi(argv[3]) : 21;
  int parts = argc > 5 ? atoi(argv[5]) : 3;
  int failures = 0;

  inject_slips = argc > 4 && atoi(argv[4]);
  for (int k = 6; k < argc && num_overrides < 64; k++) {
    if (sscanf(argv[k], "%i=%i", &override_addr[num_overrides], &override_data[num_overrides]) != 2) {
      fprintf(stderr, "bad register override %s\n", argv[k]);
      return 2;
    }
    printf("register 0x%03X = 0x%X\n", override_addr[num_overrides], override_data[num_overrides]);
    num_overrides++;
  }
  if (parts < 1 || parts > 3) {
    fprintf(stderr, "PARTS must be 1, 2 or 3\n");
    return 2;
  }
  printf("channel: 150 kHz per laser, 40 MHz offset, drift 2 Hz per symbol, polarization rotation, 3 dB tilt,\n"
         "skews 0 to 21 symbols, seed %d\n",
         seed);
  for (adaptive = 0; adaptive < 2; adaptive++)
    if ((parts >> adaptive) & 1)
      failures += part(words, snr, seed);
  printf("%s: %d failure%s\n", failures ? "FAILED" : "PASSED", failures, failures == 1 ? "" : "s");
  return failures ? 1 : 0;
}
