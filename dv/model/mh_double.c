#include <complex.h>
#include <math.h>
#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"
#include "mh_adapt.h"

#define RING 64
#define HALF_RING 32

typedef struct {
  int valid[MH_NUM_SC];
  int pilot[MH_NUM_SC];
  double complex x[MH_NUM_SC][MH_NUM_POL][MH_SAMPLES];
  double complex z[MH_NUM_SC][MH_NUM_POL][MH_NUM_LANES];
  double complex y[MH_NUM_SC][MH_NUM_POL];
  double nco;
  double loop_f;
  int locked;
  int u[MH_NUM_SC];
  double quality[MH_NUM_SC];
  int out_symbol[MH_NUM_SC][MH_NUM_LANES];
} dword_t;

static dword_t ring[RING];
static double half_sums[HALF_RING][MH_NUM_SC][MH_NUM_PHASES];
static mh_cfg_t cfg;
static int num_sc, next_word;
static double nco, loop_f, loop_r, smooth;
static int locked, in_band_count, out_band_count, gear, gear_count;
static double complex prev_z[MH_NUM_SC][MH_NUM_POL], word_z[MH_NUM_SC][MH_NUM_POL][MH_NUM_LANES];
static int unwrap_u[MH_NUM_SC];
static mh_pilot_t pilots[MH_NUM_SC][MH_NUM_POL];
static mh_dwavg_t wavg;

static dword_t *at(int word) { return &ring[mh_mod(word, RING)]; }

void mh_double_init(int sc_count)
{
  num_sc = sc_count < 1 ? 1 : (sc_count > MH_NUM_SC ? MH_NUM_SC : sc_count);
  mh_regs_decode(&cfg);
  mh_dadapt_reset(&cfg);
  memset(ring, 0, sizeof ring);
  memset(half_sums, 0, sizeof half_sums);
  memset(prev_z, 0, sizeof prev_z);
  memset(word_z, 0, sizeof word_z);
  memset(unwrap_u, 0, sizeof unwrap_u);
  memset(pilots, 0, sizeof pilots);
  mh_dwavg_reset(&wavg, num_sc);
  nco = loop_f = loop_r = smooth = 0.0;
  locked = in_band_count = out_band_count = 0;
  gear = gear_count = 0;
  next_word = 0;
}

static double slice_level(double v) { return v < -2.0 ? -3.0 : (v < 0.0 ? -1.0 : (v < 2.0 ? 1.0 : 3.0)); }

/* distance to the nearest level, clamped like the fixed chain's 127 at a level spacing of 128 */
static double bps_error(double v) { return fmin(fabs(v - slice_level(v)), 127.0 / 64.0); }

/* equalizer, derotation and phase search of word m, with the taps after clock m + 1 */
static void equalize(int m)
{
  dword_t *w = at(m), *prev = at(m - 1), *next = at(m + 1);
  double f = m >= 14 ? at(m - 14)->loop_f : 0.0;

  for (int sc = 0; sc < num_sc; sc++) {
    double complex taps[MH_NUM_COEF];
    mh_dadapt_in_t in;

    mh_dadapt_taps(sc, taps);
    for (int out = 0; out < MH_NUM_POL; out++)
      for (int lane = 0; lane < MH_NUM_LANES; lane++) {
        double complex acc = 0.0;
        for (int in_pol = 0; in_pol < MH_NUM_POL; in_pol++)
          for (int t = 0; t < MH_NUM_TAPS; t++) {
            int j = 2 * lane + 3 - t;
            double complex x = j < 0 ? (m > 0 ? prev->x[sc][in_pol][j + 8] : 0.0)
                                     : (j >= 8 ? next->x[sc][in_pol][j - 8] : w->x[sc][in_pol][j]);
            acc += taps[(out * 2 + in_pol) * MH_NUM_TAPS + t] * x;
          }
        if (lane == 0)
          w->y[sc][out] = acc;
        w->z[sc][out][lane] = acc / 64.0 * cexp(-2.0 * M_PI * I * (nco + lane * f));
      }

    in.valid = w->valid[sc];
    memcpy(in.x, w->x[sc], sizeof in.x);
    memcpy(in.y, w->y[sc], sizeof in.y);
    memcpy(in.z, w->z[sc], sizeof in.z);
    in.nco_phase = nco;
    mh_dadapt_word(m, sc, &in);
  }
  w->nco = nco;
  nco = fmod(nco + 4.0 * f, 1.0);

  /* phase search distances */
  for (int sc = 0; sc < num_sc; sc++)
    for (int h = 0; h < 2; h++)
      for (int b = 0; b < MH_NUM_PHASES; b++) {
        double total = 0.0;
        double complex rot = cexp(-2.0 * M_PI * I * (b - 8) / 64.0);
        if (w->valid[sc])
          for (int lane = 2 * h; lane < 2 * h + 2; lane++)
            for (int pol = 0; pol < MH_NUM_POL; pol++) {
              double complex r = w->z[sc][pol][lane] * rot;
              double er = bps_error(creal(r)), ei = bps_error(cimag(r));
              total += er * er + ei * ei;
            }
        half_sums[mh_mod(2 * m + h, HALF_RING)][sc][b] = total;
      }

  /* window and unwrap of block m - 4 */
  if (m - 4 >= 0)
    for (int sc = 0; sc < num_sc; sc++) {
      int block = m - 4, best = 0;
      double best_sum = 0.0;
      for (int b = 0; b < MH_NUM_PHASES; b++) {
        double total = 0.0;
        for (int k = 0; k < 16; k++) {
          int half = 2 * block - 7 + k;
          if (half >= 0)
            total += half_sums[mh_mod(half, HALF_RING)][sc][b];
        }
        if (b == 0 || total < best_sum) {
          best = b;
          best_sum = total;
        }
      }
      if (at(block)->valid[sc])
        unwrap_u[sc] = mh_model_unwrap(unwrap_u[sc], best);
      at(block)->u[sc] = unwrap_u[sc];
      at(block)->quality[sc] = 256.0 * best_sum;
      mh_dadapt_block(block, sc, (best - 8) / 64.0);
    }
}

/* fourth-power differential detector, loop filter and lock of word m, which reads the failed flags of clock m + 12 */
static void detect(int m)
{
  dword_t *w = at(m), *prev = at(m - 1);
  double complex sum = 0.0;
  int included = 0;
  int in_band = 0;
  int excluded = m >= 6 && at(m - 6)->locked ? mh_dwavg_failed(&wavg, m + 12) : 0;
  int four = m >= 11 && at(m - 11)->locked;

  /* one-symbol difference while unlocked, four symbols (lane l of the previous word) in lock */
  for (int sc = 0; sc < num_sc; sc++)
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      for (int lane = 0; lane < MH_NUM_LANES; lane++) {
        double complex z = w->z[sc][pol][lane];
        int prev_valid = lane == 0 || four ? (m > 0 && prev->valid[sc]) : w->valid[sc];
        if (cfg.enable[sc] && w->valid[sc] && prev_valid && !((excluded >> sc) & 1)) {
          double complex d = z * conj(four ? word_z[sc][pol][lane] : prev_z[sc][pol]);
          d = d * d;
          sum += d * d;
          included = 1;
        }
        prev_z[sc][pol] = z;
        word_z[sc][pol][lane] = z;
      }

  if (included) {
    double e = carg(sum) / (2.0 * M_PI) / (four ? 16.0 : 4.0);
    int kp = locked ? (gear < cfg.trk_kp ? gear : cfg.trk_kp) : cfg.acq_kp;
    int ki = locked ? cfg.trk_ki : cfg.acq_ki;
    double band = cfg.lock_band / 262144.0;
    loop_r += e * ldexp(1.0, -(ki + 12));
    loop_f += e * ldexp(1.0, -kp) + loop_r;
    smooth += (e - smooth) / 64.0;
    in_band = fabs(smooth) <= band;
  }
  {
    int count = cfg.lock_count ? cfg.lock_count : 1;
    int locked_before = locked;

    /* lock counters */
    if (in_band) {
      in_band_count = in_band_count < count ? in_band_count + 1 : count;
      out_band_count = 0;
      if (in_band_count == count) {
        if (!locked && mh_model_option("fo_clear_r", -1) > 0)
          loop_r = 0.0;
        locked = 1;
      }
    } else {
      out_band_count = out_band_count < count ? out_band_count + 1 : count;
      if (out_band_count == count) {
        in_band_count = 0;
        locked = 0;
      } else if (included) {
        in_band_count = 0;
      }
    }
    if (!locked_before) {
      gear = cfg.acq_kp;
      gear_count = 0;
    } else if (included && gear < cfg.trk_kp && ++gear_count == 1 << gear) {
      gear++;
      gear_count = 0;
    }
  }
  w->loop_f = loop_f;
  w->locked = locked;
  mh_dadapt_locked(m, locked);
}

static int io_locked(void *context, int clock)
{
  (void)context;
  return clock >= 18 ? at(clock - 18)->locked : 0;
}

static int io_acquiring(void *context, int clock, int sc)
{
  (void)context;
  return mh_dadapt_acquiring(clock, sc);
}

static int io_restore(void *context, int clock, int sc)
{
  (void)context;
  return mh_dadapt_restore(clock, sc);
}

static int io_skew(void *context, int clock, int sc)
{
  (void)context;
  (void)clock;
  return cfg.skew[sc];
}

static const mh_wavg_io_t double_io = {0, io_locked, io_acquiring, io_restore, 0, io_skew};

/* skew of output word a, which is fixed at its value when the model was started */
static void align_word(int a)
{
  mh_dwavg_word_t *aw = mh_dwavg_word(&wavg, a);

  memset(aw, 0, sizeof *aw);
  aw->cfg = cfg;
  for (int sc = 0; sc < num_sc; sc++)
    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      int symbol = 4 * a + lane - cfg.skew[sc];
      dword_t *src;
      at(a)->out_symbol[sc][lane] = symbol;
      if (symbol < 0)
        continue;
      src = at(symbol >> 2);
      aw->u[sc][lane] = src->u[sc];
      aw->quality[sc][lane] = src->quality[sc];
      aw->pilot[sc] |= ((src->pilot[sc] >> (symbol & 3)) & 1) << lane;
      if (src->valid[sc])
        aw->lane_valid[sc] |= 1 << lane;
    }
}

/* derotation by the common phase, pilot check, quadrant correction and decisions of output word w */
static void slice_word(int word, int *out_valid, int *out_pilot, int *out_i, int *out_q, int *out_hard)
{
  mh_dwavg_word_t *aw = mh_dwavg_word(&wavg, word);

  for (int sc = 0; sc < num_sc; sc++) {
    double complex v[MH_NUM_POL][MH_NUM_LANES];
    int kc_before[MH_NUM_POL], pilot_lane = -1;

    out_valid[sc] = cfg.enable[sc] ? aw->lane_valid[sc] : 0;
    out_pilot[sc] = aw->pilot[sc];
    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      int symbol = at(word)->out_symbol[sc][lane];
      for (int pol = 0; pol < MH_NUM_POL; pol++)
        v[pol][lane] = symbol < 0 ? 0.0
                                  : at(symbol >> 2)->z[sc][pol][symbol & 3] *
                                        cexp(-2.0 * M_PI * I * aw->phase[sc][lane] / 4096.0);
      if (pilot_lane < 0 && ((out_pilot[sc] >> lane) & 1))
        pilot_lane = lane;
    }

    for (int pol = 0; pol < MH_NUM_POL; pol++) {
      kc_before[pol] = pilots[sc][pol].kc;
      if (pilot_lane >= 0 && !aw->qualified[sc] && !pilots[sc][pol].sync) {
        mh_pilot_drop(&pilots[sc][pol]);
      } else if (pilot_lane >= 0 && ((out_valid[sc] >> pilot_lane) & 1)) {
        double complex p = v[pol][pilot_lane];
        int g = creal(p) >= 0.0 ? (cimag(p) >= 0.0 ? 0 : 3) : (cimag(p) >= 0.0 ? 1 : 2);
        mh_pilot_check(&pilots[sc][pol], g, cfg.sync_count, cfg.loss_count);
      } else if (pilot_lane >= 0) {
        mh_pilot_skip(&pilots[sc][pol]);
      }
    }

    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      if (!((out_valid[sc] >> lane) & 1))
        continue;
      for (int pol = 0; pol < MH_NUM_POL; pol++) {
        int kc = pilot_lane >= 0 && lane >= pilot_lane ? pilots[sc][pol].kc : kc_before[pol];
        double complex c = v[pol][lane] * cpow(-I, kc);
        double comp[2] = {creal(c), cimag(c)};
        int gray[2], soft[2];
        for (int k = 0; k < 2; k++) {
          int level = comp[k] < -2.0 ? 0 : (comp[k] < 0.0 ? 1 : (comp[k] < 2.0 ? 2 : 3));
          double scaled = round(comp[k] * 64.0 * cfg.soft_scale[sc] / 128.0);
          gray[k] = ((level >> 1) << 1) | ((level >> 1) ^ (level & 1));
          soft[k] = (int)(scaled > 127.0 ? 127.0 : (scaled < -127.0 ? -127.0 : scaled));
        }
        out_i[sc * 8 + pol * 4 + lane] = soft[0];
        out_q[sc * 8 + pol * 4 + lane] = soft[1];
        out_hard[sc * 8 + pol * 4 + lane] = (gray[0] << 2) | gray[1];
      }
    }
  }
}

/*
 * Input word n is taken in clock n, in the order of the fixed-point chain: the
 * adaptation of clock n, which gives the taps of word n - 1, then mh_wavg of
 * clock n with that clock's acquiring and restore levels, then the detector of
 * word n - 11, which reads the failed flags of clock n + 1.
 */
void mh_double_step(const int *valid, const int *pilot, const int *in_i, const int *in_q, int *out_valid,
                    int *out_pilot, int *out_i, int *out_q, int *out_hard, int *fo_locked, double *fo_freq)
{
  int n = next_word++;
  int aligned = n - 21;
  int detected = n - 11;
  int word = n - MH_MODEL_LAG;
  dword_t *w = at(n);

  memset(w, 0, sizeof *w);
  for (int sc = 0; sc < num_sc; sc++) {
    w->valid[sc] = valid[sc] ? 1 : 0;
    w->pilot[sc] = pilot[sc] & 0xF;
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      for (int k = 0; k < MH_SAMPLES; k++)
        if (w->valid[sc])
          w->x[sc][pol][k] = in_i[sc * 16 + pol * 8 + k] + I * in_q[sc * 16 + pol * 8 + k];
  }
  if (n >= 1) {
    for (int sc = 0; sc < num_sc; sc++)
      mh_dadapt_clock(n, sc, (mh_dwavg_failed(&wavg, n) >> sc) & 1);
    equalize(n - 1);
  }
  if (aligned >= 0)
    align_word(aligned);
  mh_dwavg_run(&wavg, n, &double_io);
  if (detected >= 0)
    detect(detected);

  mh_clear_outputs(out_valid, out_pilot, out_i, out_q, out_hard);
  *fo_locked = 0;
  *fo_freq = 0.0;
  if (word < 0)
    return;
  slice_word(word, out_valid, out_pilot, out_i, out_q, out_hard);
  *fo_locked = at(word)->locked;
  *fo_freq = at(word)->loop_f;
}
