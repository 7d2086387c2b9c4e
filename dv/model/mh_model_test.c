#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"

#define NUM_SC 8

#define LOCK_DEADLINE 9000
#define LOCK_HOLD_WORDS 3000
#define TARGET_SNR_DB 14.0
#define TARGET_LINEWIDTH_HZ 150e3
#define BER_TOLERANCE 0.2

static int failures;

#define CHECK(cond, ...)                                                                                              \
  do {                                                                                                                \
    if (!(cond)) {                                                                                                    \
      failures++;                                                                                                     \
      printf("FAIL %s:%d: ", __FILE__, __LINE__);                                                                     \
      printf(__VA_ARGS__);                                                                                            \
      printf("\n");                                                                                                   \
    }                                                                                                                 \
  } while (0)

typedef struct {
  int valid[NUM_SC], pilot[NUM_SC], in_i[NUM_SC * 16], in_q[NUM_SC * 16];
  int out_valid[NUM_SC], out_pilot[NUM_SC], out_i[64], out_q[64], out_hard[64];
  int locked, freq;
  int d_valid[NUM_SC], d_pilot[NUM_SC], d_i[64], d_q[64], d_hard[64];
  int d_locked;
  double d_freq;
} io_t;

static void chan_word(io_t *io)
{
  for (int sc = 0; sc < NUM_SC; sc++)
    mh_chan_word(sc, &io->valid[sc], &io->pilot[sc], io->in_i + 16 * sc, io->in_q + 16 * sc);
}

static void model_step(io_t *io)
{
  mh_model_step(io->valid, io->pilot, io->in_i, io->in_q, io->out_valid, io->out_pilot, io->out_i, io->out_q,
                io->out_hard, &io->locked, &io->freq);
}

static void double_step(io_t *io)
{
  mh_double_step(io->valid, io->pilot, io->in_i, io->in_q, io->d_valid, io->d_pilot, io->d_i, io->d_q, io->d_hard,
                 &io->d_locked, &io->d_freq);
}

/* model at register reset values, optionally with another FO_GAIN */
static void model_start(int fo_gain)
{
  mh_model_init(NUM_SC);
  if (fo_gain >= 0)
    mh_model_shadow_write(0x014, fo_gain, 0xF);
  mh_model_datapath_reset();
}

static void program_taps(void)
{
  for (int sc = 0; sc < NUM_SC; sc++) {
    int re[28], im[28];
    mh_chan_taps(sc, re, im);
    for (int c = 0; c < 28; c++)
      mh_model_shadow_write(0x400 + 0x80 * sc + 0x20 * (c / 7) + 4 * (c % 7), (re[c] & 0xFFF) | ((im[c] & 0xFFF) << 16),
                            0xF);
  }
}

static double freq_mhz(int freq) { return freq / 16777216.0 * 1.8e3; }

/* unit formulas against values worked out by hand */
static void test_units(void)
{
  int c, s, re, im, hard, index, quality;
  int half[16 * 16];

  CHECK(mh_model_phasor_entry(0) == 1023, "C[0] %d", mh_model_phasor_entry(0));
  CHECK(mh_model_phasor_entry(256) == 945, "C[256] %d", mh_model_phasor_entry(256));
  CHECK(mh_model_phasor_entry(512) == 723, "C[512] %d", mh_model_phasor_entry(512));
  CHECK(mh_model_phasor_entry(768) == 391, "C[768] %d", mh_model_phasor_entry(768));
  CHECK(mh_model_phasor_entry(1022) == 2, "C[1022] %d", mh_model_phasor_entry(1022));
  CHECK(mh_model_phasor_entry(1023) == 1, "C[1023] %d", mh_model_phasor_entry(1023));
  mh_model_phasor(0, &c, &s);
  CHECK(c == 1023 && s == 1, "P(0) %d %d", c, s);
  mh_model_phasor(1024, &c, &s);
  CHECK(c == -1 && s == 1023, "P(1024) %d %d", c, s);
  mh_model_phasor(2048 + 512, &c, &s);
  CHECK(c == -723 && s == -724, "P(2560) %d %d", c, s);
  mh_model_phasor(3072, &c, &s);
  CHECK(c == 1 && s == -1023, "P(3072) %d %d", c, s);

  mh_model_derotate(192, 64, 1024, &re, &im);
  CHECK(re == 64 && im == -192, "derotate quarter turn %d %d", re, im);
  mh_model_derotate(-192, -64, 0, &re, &im);
  CHECK(re == -192 && im == -64, "derotate zero %d %d", re, im);

  CHECK(mh_model_cordic(1000, 0) == 73, "cordic(1000, 0) %d", mh_model_cordic(1000, 0));
  CHECK(mh_model_cordic(-1000, 0) == 32695, "cordic(-1000, 0) %d", mh_model_cordic(-1000, 0));
  CHECK(mh_model_cordic(0, 1000) == 16311, "cordic(0, 1000) %d", mh_model_cordic(0, 1000));
  CHECK(mh_model_cordic(-500, -800) == -22219, "cordic(-500, -800) %d", mh_model_cordic(-500, -800));
  CHECK(mh_model_cordic(0, 0) == 18101, "cordic(0, 0) %d", mh_model_cordic(0, 0));

  CHECK(mh_model_fd_quantize(600) == 127 && mh_model_fd_quantize(-600) == -127, "detector quantizer clamp");
  CHECK(mh_model_fd_quantize(3) == 2 && mh_model_fd_quantize(-3) == -1 && mh_model_fd_quantize(-5) == -2,
        "detector quantizer rounding %d %d %d", mh_model_fd_quantize(3), mh_model_fd_quantize(-3),
        mh_model_fd_quantize(-5));
  mh_model_fd_term(48, 48, 48, 16, &re, &im);
  CHECK(re == 0 && im == 1, "detector term %d %d", re, im);
  mh_model_fd_term(127, 127, 127, -127, &re, &im);
  CHECK(re == 7688 && im == 0, "detector term full scale %d %d", re, im);
  mh_model_fd_term(100, 0, 0, 100, &re, &im);
  CHECK(re == 72 && im == 0, "detector term, negative rounding %d %d", re, im);

  CHECK(mh_model_bps_distance(8, 64, 192, -64, -192) == 0, "bps distance on grid");
  CHECK(mh_model_bps_distance(8, 100, 30, 0, 0) == 665, "bps distance %d", mh_model_bps_distance(8, 100, 30, 0, 0));
  CHECK(mh_model_bps_distance(8, 400, 0, 0, 0) == 1776, "bps distance clamp %d", mh_model_bps_distance(8, 400, 0, 0, 0));
  CHECK(mh_model_bps_distance(0, 400, 0, 0, 0) == 1535, "bps distance eighth turn %d", mh_model_bps_distance(0, 400, 0, 0, 0));

  for (int h = 0; h < 16; h++)
    for (int b = 0; b < 16; b++)
      half[h * 16 + b] = (b == 5 || b == 9) ? 50 : 100 + b;
  mh_model_bps_window(half, &index, &quality);
  CHECK(index == 5 && quality == 800, "bps window tie %d %d", index, quality);
  half[3 * 16 + 9] = 49;
  mh_model_bps_window(half, &index, &quality);
  CHECK(index == 9 && quality == 799, "bps window %d %d", index, quality);

  CHECK(mh_model_unwrap(0, 15) == 448, "unwrap 0 15");
  CHECK(mh_model_unwrap(448, 0) == 512, "unwrap 448 0");
  CHECK(mh_model_unwrap(512, 8) == 0, "unwrap 512 8");
  CHECK(mh_model_unwrap(4000, 10) == 128, "unwrap 4000 10");

  mh_model_slice_symbol(192, -64, 0, 32, &re, &im, &hard);
  CHECK(re == 48 && im == -16 && hard == 9, "slice %d %d %d", re, im, hard);
  mh_model_slice_symbol(192, -200, 0, 255, &re, &im, &hard);
  CHECK(re == 127 && im == -127 && hard == 8, "slice clamp %d %d %d", re, im, hard);
}

/* pilot bit pairs of one LFSR start, as quadrants */
static void pilot_quadrants(uint32_t state, int count, int *quadrant)
{
  static const int of_bits[4] = {0, 3, 1, 2};

  for (int k = 0; k < count; k++) {
    int bits = 0;
    for (int step = 0; step < 2; step++) {
      int b = ((state >> 14) ^ (state >> 13)) & 1;
      state = ((state << 1) | (uint32_t)b) & 0x7FFF;
      bits = (bits << 1) | b;
    }
    quadrant[k] = of_bits[bits];
  }
}

/* pilot bit pairs of the channel from LFSR state 0x4B3D, worked out by hand (I bit first, 1 for negative) */
static void test_lfsr(void)
{
  const int expect[8] = {2, 3, 2, 2, 2, 0, 3, 1};
  int pairs[8], ok = 1;

  mh_chan_init(1, 1);
  mh_chan_set_sc(0, "pilot_phase", 9);
  mh_chan_set_sc(0, "lfsr_x", 0x4B3D);
  for (int n = 0; n < 140; n++) {
    io_t io;
    mh_chan_word(0, &io.valid[0], &io.pilot[0], io.in_i, io.in_q);
  }
  for (int k = 0; k < 8; k++) {
    int li, lq;
    ok &= mh_chan_tx_symbol(0, 0, 64 * k + 9, &li, &lq);
    pairs[k] = (li < 0) << 1 | (lq < 0);
    ok &= (li == 3 || li == -3) && (lq == 3 || lq == -3);
    CHECK(pairs[k] == expect[k], "pilot %d carries bits %d, expected %d", k, pairs[k], expect[k]);
  }
  CHECK(ok, "pilots not at the corner levels");
}

/* one checked pilot, 1 when a polarization in sync failed it, confirmed or not */
static int failed_check(mh_pilot_t *p, int g, int sync_count, int loss_count)
{
  int was = p->sync, kc = p->kc;

  mh_pilot_check(p, g, sync_count, loss_count);
  return was && p->kc != kc;
}

/*
 * Gaps in sync and while acquiring, from a source that lost the symbols of the gap and
 * strobed its pilots there (skipped pilots) and from one that paused (no strobe). No check
 * may fail, sync comes at the eleventh checked pilot unless skipped pilots cleared a partly
 * filled history, and every case ends in sync with the true correction. A slip at the
 * first pilot after a gap in sync fails one check and is corrected there.
 */
static void test_pilot_gaps(void)
{
  static const struct {
    int before, lost;
  } gap[] = {{20, 1}, {20, 3}, {20, 25}, {9, 2}, {4, 2}, {14, 1}};
  int quadrant[120];

  pilot_quadrants(0x2C51, 120, quadrant);
  for (int k = 0; k < (int)(sizeof gap / sizeof gap[0]); k++)
    for (int lost = 0; lost < 2; lost++)
      for (int slip = 0; slip < (gap[k].before > 10 ? 2 : 1); slip++) {
        mh_pilot_t p;
        int h = (k + lost) & 3, fails = 0, checked = 0, sync_at = -1, next;
        int expect_sync = lost && gap[k].before < 8 ? gap[k].before + 10 : 10;
        mh_pilot_reset(&p);
        for (next = 0; next < gap[k].before; next++, checked++) {
          fails += failed_check(&p, (quadrant[next] + h) & 3, 3, 4);
          if (p.sync && sync_at < 0)
            sync_at = checked;
        }
        if (lost) {
          for (int m = 0; m < gap[k].lost; m++)
            mh_pilot_skip(&p);
          next += gap[k].lost;
        }
        h = (h + slip) & 3;
        for (int end = next + 30; next < end; next++, checked++) {
          fails += failed_check(&p, (quadrant[next] + h) & 3, 3, 4);
          if (p.sync && sync_at < 0)
            sync_at = checked;
        }
        CHECK(fails == slip && p.sync && p.kc == h && sync_at == expect_sync,
              "gap of %d pilots after %d, source %s%s: %d failed checks, sync %d from checked pilot %d "
              "(%d expected), k_c %d for %d",
              gap[k].lost, gap[k].before, lost ? "lost them" : "paused", slip ? ", slip after the gap" : "", fails,
              p.sync, sync_at, expect_sync, p.kc, h);
      }
}

/* acquisition under each hypothesis, then slips while in sync */
static void test_pilot_tracker(void)
{
  int quadrant[64];

  pilot_quadrants(0x1234, 64, quadrant);
  for (int h = 0; h < 4; h++) {
    mh_pilot_t p;
    int sync_at = -1;
    mh_pilot_reset(&p);
    for (int k = 0; k < 20; k++) {
      mh_pilot_check(&p, (quadrant[k] + h) & 3, 3, 4);
      if (p.sync && sync_at < 0)
        sync_at = k;
    }
    CHECK(sync_at == 10 && p.kc == h, "hypothesis %d: sync at pilot %d, k_c %d", h, sync_at, p.kc);
  }

  {
    mh_pilot_t p;
    int slips = 0, sync_lost = 0, offset = 1, r;
    mh_pilot_reset(&p);
    for (int k = 0; k < 64; k++) {
      if (k == 20 || k == 21)
        offset++;
      if (k == 30)
        offset += 2;
      if (k == 40)
        offset++;
      if (k == 45)
        offset--;
      r = mh_pilot_check(&p, (quadrant[k] + offset) & 3, 3, 4);
      slips += r != 0;
      sync_lost += k > 11 && !p.sync;
      if (k > 11)
        CHECK(p.kc == (offset & 3), "pilot %d: k_c %d for offset %d", k, p.kc, offset & 3);
    }
    CHECK(slips == 5 && sync_lost == 0, "slips %d (5 expected), pilots out of sync %d", slips, sync_lost);
  }

  {
    mh_pilot_t p;
    int k, lost_at = -1;
    mh_pilot_reset(&p);
    for (k = 0; k < 12; k++)
      mh_pilot_check(&p, quadrant[k], 3, 4);
    CHECK(p.sync && p.kc == 0, "no sync before the loss test");
    for (; k < 24 && lost_at < 0; k++) {
      mh_pilot_check(&p, (quadrant[k] + k - 11) & 3, 3, 4);
      if (!p.sync)
        lost_at = k;
    }
    CHECK(lost_at == 15, "sync lost at pilot %d, expected 15", lost_at);
  }

  {
    int re, im;
    mh_pilot_correct(100, -30, 1, &re, &im);
    CHECK(re == -30 && im == -100, "correction 1: %d %d", re, im);
    mh_pilot_correct(100, -30, 3, &re, &im);
    CHECK(re == 30 && im == 100, "correction 3: %d %d", re, im);
    CHECK(mh_pilot_quadrant(0, 0) == 0 && mh_pilot_quadrant(-1, 0) == 1 && mh_pilot_quadrant(-1, -1) == 2 &&
              mh_pilot_quadrant(0, -1) == 3,
          "pilot quadrants");
  }
}

static uint32_t test_random(uint32_t *state)
{
  *state ^= *state << 13;
  *state ^= *state >> 17;
  *state ^= *state << 5;
  return *state;
}

/*
 * Recovery flag, confirmation and dropped pilots. Two slips two checked pilots apart end a sync
 * that is not yet confirmed, with the second slip corrected, and neither slips three apart nor
 * two apart after 8 passes in a row end it, nor do two failures with a skipped pilot and a pass
 * between them. A sync is reported, and its failed checks count as slips, only once it is
 * confirmed. A false sequence leaves sync after the mean number of pilots that the
 * specification gives for each LOSS_COUNT. A dropped pilot clears a partly filled history, and
 * acquisition starts again at the next pilot.
 */
static void test_pilot_recovery(void)
{
  static const int loss[4] = {2, 4, 8, 15};
  static const double mean_expect[4] = {2.8, 4.9, 7.2, 8.3};
  static const int within_expect[4] = {7, 13, 21, 27};
  int quadrant[200];
  uint32_t state = 0x9E3779B9u;

  pilot_quadrants(0x3A17, 200, quadrant);
  for (int first = 12; first <= 30; first += 18)
    for (int apart = 2; apart <= 3; apart++) {
      mh_pilot_t p;
      int offset = 0, fails = 0, left_at = -1, sync_again = -1;
      mh_pilot_reset(&p);
      for (int k = 0; k < 60; k++) {
        if (k == first || k == first + apart)
          offset++;
        fails += failed_check(&p, (quadrant[k] + offset) & 3, 3, 4);
        if (k > 10 && !p.sync && left_at < 0)
          left_at = k;
        if (left_at >= 0 && p.sync && sync_again < 0)
          sync_again = k;
      }
      if (first == 12 && apart == 2)
        CHECK(fails == 2 && left_at == 14 && sync_again == 25 && p.kc == 2,
              "slips at pilots 12 and 14: %d failed checks, left sync at %d (14), sync again at %d (25), k_c %d (2)",
              fails, left_at, sync_again, p.kc);
      else
        CHECK(fails == 2 && left_at < 0 && p.kc == 2, "slips at pilots %d and %d: %d failed checks, left sync at %d, k_c %d",
              first, first + apart, fails, left_at, p.kc);
    }

  {
    mh_pilot_t p;
    int fails = 0, k;
    mh_pilot_reset(&p);
    for (k = 0; k < 16; k++) {
      int offset = k >= 15 ? 2 : (k >= 12 ? 1 : 0);
      if (k == 13)
        mh_pilot_skip(&p);
      else
        fails += failed_check(&p, (quadrant[k] + offset) & 3, 3, 4);
    }
    CHECK(fails == 2 && p.sync && p.kc == 2, "failures around a skipped pilot: %d failed checks, sync %d, k_c %d",
          fails, p.sync, p.kc);
  }

  {
    mh_pilot_t p;
    int pulses = 0, reported_at = -1;
    mh_pilot_reset(&p);
    for (int k = 0; k < 40; k++) {
      int offset = k >= 30 ? 2 : (k >= 12 ? 1 : 0);
      pulses += mh_pilot_check(&p, (quadrant[k] + offset) & 3, 3, 4);
      if (mh_pilot_reported(&p) && reported_at < 0)
        reported_at = k;
    }
    CHECK(pulses == 1 && reported_at == 20 && p.kc == 2,
          "young and confirmed slips: %d slip pulses (1), reported from pilot %d (20), k_c %d (2)", pulses,
          reported_at, p.kc);
  }

  for (int l = 0; l < 4; l++) {
    enum { TRIALS = 20000 };
    static int length[TRIALS];
    int beyond = 0;
    double mean = 0.0;
    for (int t = 0; t < TRIALS; t++) {
      mh_pilot_t p;
      int k;
      mh_pilot_reset(&p);
      for (k = 0; k < 11; k++)
        mh_pilot_check(&p, quadrant[k], 1, loss[l]);
      CHECK(p.sync, "no sync before the false sequence");
      for (length[t] = 0; p.sync && length[t] < 1000; length[t]++)
        mh_pilot_check(&p, (int)(test_random(&state) >> 30), 1, loss[l]);
      mean += length[t];
      if (length[t] > within_expect[l])
        beyond++;
    }
    mean /= TRIALS;
    CHECK(fabs(mean - mean_expect[l]) < 0.2 && beyond <= TRIALS / 100,
          "LOSS_COUNT %d: false sequence in sync for %.2f checked pilots (%.1f), %d of %d beyond %d", loss[l], mean,
          mean_expect[l], beyond, TRIALS, within_expect[l]);
  }

  {
    mh_pilot_t p;
    int fails = 0, sync_at = -1, k;
    mh_pilot_reset(&p);
    for (k = 0; k < 5; k++)
      fails += failed_check(&p, (quadrant[k] + 3) & 3, 3, 4);
    mh_pilot_drop(&p);
    CHECK(!p.sync && p.fill == 0, "dropped pilot: sync %d, fill %d", p.sync, p.fill);
    for (k++; k < 40; k++) {
      fails += failed_check(&p, (quadrant[k] + 3) & 3, 3, 4);
      if (p.sync && sync_at < 0)
        sync_at = k;
    }
    CHECK(fails == 0 && sync_at == 16 && p.kc == 3, "after a dropped pilot: %d failed checks, sync at %d (16), k_c %d",
          fails, sync_at, p.kc);
  }
}

/* reciprocal unit, raw weights and the new vector of one boundary */
static void test_weights(void)
{
  const int x[5] = {16, 100, 1000, 4096, 131071}, y_expect[5] = {65520, 41938, 33554, 65520, 32765};
  const int z_expect[5] = {27, 25, 22, 19, 15};
  const int variance[8] = {100, 200, 400, 800, 1600, 3200, 6400, 131071}, active[8] = {1, 1, 1, 1, 1, 1, 0, 1};
  const int raw_expect[8] = {42944512, 21472256, 10736128, 5368064, 2684032, 1342016, 671008, 32765};
  const int weight_expect[8] = {33274, 16637, 8324, 4159, 2079, 1039, 0, 24};
  int raw[8], weight[8], none[8] = {0}, sum = 0;

  CHECK(mh_wavg_reciprocal_entry(0) == 64528 && mh_wavg_reciprocal_entry(1) == 62602 &&
            mh_wavg_reciprocal_entry(31) == 33026,
        "reciprocal table %d %d %d", mh_wavg_reciprocal_entry(0), mh_wavg_reciprocal_entry(1),
        mh_wavg_reciprocal_entry(31));
  for (int k = 0; k < 5; k++) {
    int y, z;
    mh_model_wavg_reciprocal(x[k], &y, &z);
    CHECK(y == y_expect[k] && z == z_expect[k], "reciprocal of %d: y %d z %d", x[k], y, z);
  }

  mh_model_wavg_weights(8, variance, active, 2, raw, weight);
  for (int sc = 0; sc < 8; sc++) {
    CHECK(raw[sc] == raw_expect[sc], "raw weight %d: %d", sc, raw[sc]);
    CHECK(weight[sc] == weight_expect[sc], "weight %d: %d", sc, weight[sc]);
    sum += weight[sc];
  }
  CHECK(sum == 65536, "weights sum to %d", sum);
  mh_model_wavg_weights(8, variance, none, 2, raw, weight);
  for (int sc = 0; sc < 8; sc++)
    CHECK(weight[sc] == 0, "no active subcarrier, weight %d: %d", sc, weight[sc]);
}

/* frequency loop fields at their reset values */
static void test_registers(void)
{
  mh_cfg_t cfg;

  mh_model_init(NUM_SC);
  CHECK(mh_model_shadow_read(0x014) == 0xFDF7, "FO_GAIN reset 0x%X", mh_model_shadow_read(0x014));
  CHECK(mh_model_shadow_read(0x018) == 0x01000800, "FO_LOCK_CFG reset 0x%X", mh_model_shadow_read(0x018));
  mh_regs_decode(&cfg);
  CHECK(cfg.acq_kp == 7 && cfg.acq_ki == 15 && cfg.trk_kp == 13 && cfg.trk_ki == 15, "gain fields %d %d %d %d",
        cfg.acq_kp, cfg.acq_ki, cfg.trk_kp, cfg.trk_ki);
  CHECK(cfg.lock_band == 2048 && cfg.lock_count == 256, "lock fields %d %d", cfg.lock_band, cfg.lock_count);
}

/* butterfly, look-ahead and coefficient load timing through the chain */
static void test_equalizer(void)
{
  io_t io;
  int taps[7] = {0, 256, 512, 1024, -256, 0, 0};

  memset(&io, 0, sizeof io);
  mh_model_init(NUM_SC);
  for (int t = 0; t < 7; t++)
    mh_model_shadow_write(0x400 + 0x80 * 2 + 4 * t, taps[t] & 0xFFF, 0xF);
  mh_model_shadow_write(0x400 + 0x80 * 2 + 0x20 + 12, 1024 << 16, 0xC);
  mh_model_datapath_reset();

  for (int n = 0; n < 24; n++) {
    memset(io.in_i, 0, sizeof io.in_i);
    memset(io.in_q, 0, sizeof io.in_q);
    for (int sc = 0; sc < NUM_SC; sc++)
      io.valid[sc] = 1;
    if (n == 0) {
      io.in_i[2 * 16 + 3] = 100;
      io.in_i[2 * 16 + 8] = 10;
      io.in_q[2 * 16 + 8] = 20;
    }
    if (n == 1)
      io.in_i[2 * 16] = 200;
    if (n == 16) {
      mh_model_shadow_write(0x400 + 0x80 * 2 + 12, 512, 0xF);
      mh_model_commit(18, 1 << 2);
    }
    if (n >= 17)
      for (int k = 0; k < 8; k++)
        io.in_i[2 * 16 + k] = 300;
    model_step(&io);
  }

  CHECK(mh_model_probe("y_re", 0, 2, 0, 0) == -20 && mh_model_probe("y_im", 0, 2, 0, 0) == 10, "eq XY lane 0: %d %d",
        mh_model_probe("y_re", 0, 2, 0, 0), mh_model_probe("y_im", 0, 2, 0, 0));
  CHECK(mh_model_probe("y_re", 0, 2, 0, 1) == 50, "eq lane 1: %d", mh_model_probe("y_re", 0, 2, 0, 1));
  CHECK(mh_model_probe("y_re", 0, 2, 0, 2) == -25, "eq lane 2: %d", mh_model_probe("y_re", 0, 2, 0, 2));
  CHECK(mh_model_probe("y_re", 0, 2, 0, 3) == 50, "eq look-ahead: %d", mh_model_probe("y_re", 0, 2, 0, 3));
  CHECK(mh_model_probe("y_re", 1, 2, 0, 0) == 200, "eq word 1: %d", mh_model_probe("y_re", 1, 2, 0, 0));
  CHECK(mh_model_probe("y_re", 0, 2, 1, 0) == 10 && mh_model_probe("y_im", 0, 2, 1, 0) == 20, "eq YY lane 0");
  CHECK(mh_model_probe("y_re", 0, 3, 0, 1) == 0 && mh_model_probe("y_re", 0, 2, 1, 1) == 0, "eq leakage");
  /* lane 0 of word 17 reaches back into word 16, so only word 18 sees the constant input alone */
  CHECK(mh_model_probe("y_re", 17, 2, 0, 1) == 300 * (1024 + 512 + 256 - 256) / 1024,
        "eq before load: %d", mh_model_probe("y_re", 17, 2, 0, 1));
  CHECK(mh_model_probe("y_re", 18, 2, 0, 0) == 300 * (512 + 512 + 256 - 256) / 1024,
        "eq load at marker: %d", mh_model_probe("y_re", 18, 2, 0, 0));
}

/* frequency word of each recent word against the loop state 14 words earlier */
static void check_loop_delay(int last_word)
{
  int errors = 0;

  for (int m = last_word - 30; m <= last_word; m++)
    errors += mh_model_probe("freq", m, 0, 0, 0) != mh_model_probe("loop_f", m - 14, 0, 0, 0) >> 8;
  CHECK(errors == 0, "frequency loop delay: %d words differ", errors);
  CHECK(mh_model_probe("freq", last_word, 0, 0, 0) != mh_model_probe("freq", last_word - 30, 0, 0, 0),
        "frequency word did not move");
}

/* clean channel, identity taps: decisions equal the transmitted symbols up to one quadrant */
static void test_clean(void)
{
  io_t io;
  const int words = 4000, start = 1500;

  mh_chan_init(NUM_SC, 3);
  model_start(-1);
  for (int n = 0; n < words; n++) {
    chan_word(&io);
    model_step(&io);
    if (n == start + MH_MODEL_LAG)
      mh_score_reset(0);
    if (n >= start + MH_MODEL_LAG)
      mh_score_word(0, n - MH_MODEL_LAG, NULL, io.out_valid, io.out_hard);
  }
  for (int sc = 0; sc < NUM_SC; sc++) {
    double symbols, errors, bits;
    mh_score_result(0, sc, &symbols, &errors, &bits);
    CHECK(symbols == 2.0 * 4 * (words - start - MH_MODEL_LAG), "clean sc %d scored %.0f symbols", sc, symbols);
    CHECK(errors == 0.0, "clean sc %d has %.0f symbol errors", sc, errors);
  }
  CHECK(io.locked, "clean channel not locked");
}

/*
 * Quarter and half-turn slips on single subcarriers of a clean channel, each 44
 * symbols ahead of a pilot: exactly the 44 symbols up to the pilot are wrong in
 * both polarizations, and each slip is counted once. Three subcarriers start in
 * other quadrants than the reference, and acquisition must find every one.
 */
static void test_slips(void)
{
  io_t io;
  const int words = 8000, start = 2000, first = 64 * 400 + 5 + 20;
  const int expect_slips[NUM_SC] = {0, 1, 2, 2, 1, 0, 0, 0};

  mh_chan_init(NUM_SC, 11);
  for (int sc = 0; sc < NUM_SC; sc++)
    mh_chan_set_sc(sc, "pilot_phase", 5);
  mh_chan_set_sc(5, "quadrant", 1);
  mh_chan_set_sc(6, "quadrant", 3);
  mh_chan_set_sc(7, "quadrant", 2);
  mh_chan_schedule(1, "slip", first, 1);
  mh_chan_schedule(2, "slip", first, 1);
  mh_chan_schedule(2, "slip", first + 3 * 64, 1);
  mh_chan_schedule(3, "slip", first, -1);
  mh_chan_schedule(3, "slip", first + 5 * 64, 1);
  mh_chan_schedule(4, "slip", first, 2);
  model_start(-1);
  mh_score_reset(0);
  mh_score_absolute(0, 1);
  for (int n = 0; n < words; n++) {
    chan_word(&io);
    if (n == 7000) {
      CHECK(mh_model_read(0x100 + 0x20 * 2 + 0x10, n) == 2, "SC_SLIPS of sc 2 before the clear: %d",
            mh_model_read(0x100 + 0x20 * 2 + 0x10, n));
      mh_model_shadow_write(0x040, 1 << 2, 0x1);
    }
    model_step(&io);
    if (n == 7100)
      CHECK(mh_model_read(0x100 + 0x20 * 2 + 0x10, n) == 0 && mh_model_read(0x100 + 0x20 * 3 + 0x10, n) == 2,
            "SC_SLIPS after clearing sc 2: %d, sc 3 %d", mh_model_read(0x100 + 0x20 * 2 + 0x10, n),
            mh_model_read(0x100 + 0x20 * 3 + 0x10, n));
    if (n >= start + MH_MODEL_LAG)
      mh_score_word(0, n - MH_MODEL_LAG, NULL, io.out_valid, io.out_hard);
  }
  for (int sc = 0; sc < NUM_SC; sc++) {
    double symbols, errors, bits;
    int last = words - 1 - MH_MODEL_LAG;
    mh_score_result(0, sc, &symbols, &errors, &bits);
    CHECK(errors == 88.0 * expect_slips[sc], "slips sc %d: %.0f symbol errors, expected %d", sc, errors,
          88 * expect_slips[sc]);
    CHECK(mh_model_probe("slips", last, sc, 0, 0) == expect_slips[sc], "slips sc %d: counted %d, expected %d", sc,
          mh_model_probe("slips", last, sc, 0, 0), expect_slips[sc]);
    CHECK(mh_model_probe("sync", last, sc, 0, 0) && mh_model_probe("sync", last, sc, 1, 0), "sc %d not in sync", sc);
  }
}

/* the mh_align and mh_wavg unit entry point against the chain on one noisy channel with skews */
static void test_unit_wavg(void)
{
  enum { WORDS = 3000, BEHIND = 32 };
  static int index[WORDS][NUM_SC], quality[WORDS][NUM_SC], valid[WORDS][NUM_SC], pilot[WORDS][NUM_SC];
  static int locked[WORDS], phase[WORDS][NUM_SC * 4], weight[WORDS][NUM_SC];
  io_t io;
  int mismatches = 0, boundaries = 0;

  mh_chan_init(NUM_SC, 17);
  mh_chan_set("snr_db", 16.0);
  mh_chan_set("linewidth_hz", 150e3);
  model_start(-1);
  mh_model_shadow_write(0x020, 0x208FF, 0xF);
  for (int sc = 0; sc < NUM_SC; sc++)
    mh_model_shadow_write(0x100 + 0x20 * sc, 0x2000 | (5 * sc), 0xF);
  mh_model_datapath_reset();
  for (int n = 0; n < WORDS + BEHIND; n++) {
    int m = n - BEHIND;
    chan_word(&io);
    model_step(&io);
    if (m < 0)
      continue;
    locked[m] = mh_model_probe("locked", m, 0, 0, 0);
    for (int sc = 0; sc < NUM_SC; sc++) {
      index[m][sc] = mh_model_probe("bps_index", m, sc, 0, 0);
      quality[m][sc] = mh_model_probe("bps_quality", m, sc, 0, 0);
      weight[m][sc] = mh_model_probe("weight", m, sc, 0, 0);
      for (int lane = 0; lane < 4; lane++)
        phase[m][sc * 4 + lane] = mh_model_probe("phase", m, sc, 0, lane);
    }
    boundaries += mh_model_probe("boundary", m, 0, 0, 0);
  }

  mh_chan_init(NUM_SC, 17);
  mh_chan_set("snr_db", 16.0);
  mh_chan_set("linewidth_hz", 150e3);
  for (int n = 0; n < WORDS; n++) {
    chan_word(&io);
    for (int sc = 0; sc < NUM_SC; sc++) {
      valid[n][sc] = io.valid[sc];
      pilot[n][sc] = io.pilot[sc];
    }
  }

  mh_unit_wavg_init(NUM_SC);
  for (int n = 0; n < WORDS; n++) {
    int zero[NUM_SC] = {0}, lane_valid[NUM_SC], out_phase[32], out_pilot[NUM_SC], restart[NUM_SC];
    int out_weight[NUM_SC], failed[NUM_SC], offset[NUM_SC], snr[NUM_SC], reference, phase_valid;
    int lock = n + 3 < WORDS ? locked[n + 3] : 0;
    mh_unit_wavg_step(valid[n], index[n], quality[n], pilot[n], lock, zero, zero, lane_valid, out_phase, out_pilot,
                      restart, out_weight, failed, offset, snr, &reference, &phase_valid);
    if (n >= 7 && n + 3 < WORDS)
      for (int k = 0; k < NUM_SC * 4; k++)
        mismatches += out_phase[k] != phase[n - 7][k];
    if (n >= 1 && n + 3 < WORDS)
      for (int sc = 0; sc < NUM_SC; sc++)
        mismatches += out_weight[sc] != weight[n - 1][sc];
  }
  CHECK(boundaries >= WORDS / 16 - 2, "only %d interval boundaries", boundaries);
  CHECK(mismatches == 0, "unit mh_wavg differs from the chain in %d values", mismatches);
}

/*
 * Subcarrier 3 turns to noise at word 3000 and subcarrier 5 loses valid from word
 * 3000 to 5000, at skew 63 and 6 dB tilt. Both must fail with weight zero,
 * subcarrier 5 must be restored, the weights must sum to one at every word, and the
 * healthy subcarriers keep deciding without error, so neither the drop nor the
 * restore moved the common phase.
 */
static void test_sc_dies(void)
{
  enum { WORDS = 8000, BEHIND = 30, DROP = 3000, BACK = 5000 };
  io_t io;
  int bad_sums = 0, failed_at[NUM_SC], restored_at = -1, weight_while_failed = 0;
  int noise_syncs = 0;

  mh_chan_init(NUM_SC, 23);
  mh_chan_set("snr_db", 30.0);
  mh_chan_set("linewidth_hz", 150e3);
  mh_chan_set("tilt_db", 6.0);
  mh_chan_schedule(3, "noise_only", DROP, 1);
  mh_chan_schedule(5, "valid", DROP, 0);
  mh_chan_schedule(5, "valid", BACK, 1);
  model_start(-1);
  /* noise reaches a variance of only about 14,000, below the reset threshold of 16,384 */
  mh_model_shadow_write(0x028, 0x332000, 0xF);
  program_taps();
  mh_score_reset(0);
  mh_score_absolute(0, 1);
  for (int sc = 0; sc < NUM_SC; sc++) {
    mh_model_shadow_write(0x100 + 0x20 * sc, 0x2000 | 63, 0xF);
    mh_chan_set_sc(sc, "skew_symbols", 63);
    failed_at[sc] = -1;
  }
  mh_model_datapath_reset();
  for (int n = 0; n < WORDS; n++) {
    int m = n - BEHIND, sum = 0;
    chan_word(&io);
    model_step(&io);
    if (n - MH_MODEL_LAG >= 2000) {
      int skew[NUM_SC];
      for (int sc = 0; sc < NUM_SC; sc++)
        skew[sc] = 63;
      mh_score_word(0, n - MH_MODEL_LAG, skew, io.out_valid, io.out_hard);
    }
    if (m < 2000)
      continue;

    /* no pilot sync taken on the noise of sc 3 */
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      noise_syncs += m > DROP && mh_model_probe("sync", m, 3, pol, 0) && !mh_model_probe("sync", m - 1, 3, pol, 0);

    for (int sc = 0; sc < NUM_SC; sc++) {
      int weight = mh_model_probe("weight_raw", m, sc, 0, 0), failed = mh_model_probe("failed", m, sc, 0, 0);
      sum += weight;
      if (failed && failed_at[sc] < 0)
        failed_at[sc] = m;
      if (sc == 5 && failed_at[5] >= 0 && !failed && restored_at < 0)
        restored_at = m;
      weight_while_failed += failed && weight != 0 && mh_model_probe("failed", m - 49, sc, 0, 0);
    }
    bad_sums += sum != 1 << 20;
  }
  CHECK(bad_sums == 0, "weights do not sum to one in %d words", bad_sums);
  CHECK(weight_while_failed == 0, "%d words with weight on a subcarrier failed for 49 words", weight_while_failed);
  CHECK(failed_at[3] > DROP && failed_at[3] < DROP + 200, "noisy sc 3 failed at word %d", failed_at[3]);
  CHECK(failed_at[5] > DROP && failed_at[5] < DROP + 200, "silent sc 5 failed at word %d", failed_at[5]);
  CHECK(restored_at > BACK && restored_at < BACK + 200, "sc 5 restored at word %d", restored_at);
  CHECK(noise_syncs == 0, "noisy sc 3: %d syncs declared on noise", noise_syncs);
  for (int sc = 0; sc < NUM_SC; sc++) {
    double symbols, errors, bits;
    mh_score_result(0, sc, &symbols, &errors, &bits);
    if (sc != 3 && sc != 5)
      CHECK(failed_at[sc] < 0 && errors <= 2.0, "healthy sc %d: failed at %d, %.0f errors", sc, failed_at[sc], errors);
  }
}

/* skew change: gap and drop sizes and the symbol mapping on each side of the switch */
static void test_skew(void)
{
  io_t io;
  const int commit_word = 1024, words = 1400;
  int quadrant_ok[NUM_SC], invalid_after[NUM_SC], mismatches = 0;
  int d_old[NUM_SC] = {0, 0, 7, 3, 0, 0, 0, 0}, d_new[NUM_SC] = {0, 5, 2, 3, 0, 0, 0, 0};

  mh_chan_init(NUM_SC, 5);
  model_start(-1);
  for (int sc = 0; sc < NUM_SC; sc++)
    mh_model_shadow_write(0x100 + 0x20 * sc, 0x2000 | d_old[sc], 0xF);
  mh_model_datapath_reset();
  for (int sc = 0; sc < NUM_SC; sc++) {
    quadrant_ok[sc] = 0;
    invalid_after[sc] = 0;
  }
  mh_score_reset(1);
  for (int n = 0; n < words; n++) {
    int w = n - MH_MODEL_LAG;
    if (n == 1)
      for (int sc = 0; sc < NUM_SC; sc++)
        mh_model_shadow_write(0x100 + 0x20 * sc, 0x2000 | d_new[sc], 0xF);
    chan_word(&io);
    if (n == commit_word)
      mh_model_commit(commit_word, 0);
    model_step(&io);
    if (w < 600)
      continue;
    if (w < commit_word - 8) {
      mh_score_word(1, w, d_old, io.out_valid, io.out_hard);
      continue;
    }
    for (int sc = 0; sc < NUM_SC; sc++)
      for (int lane = 0; lane < 4; lane++) {
        int p = 4 * w + lane;
        int after = p >= 4 * commit_word + d_old[sc];
        int symbol = after ? p - d_new[sc] : p - d_old[sc];
        int expect_valid = !after || symbol >= 4 * commit_word;
        int valid = (io.out_valid[sc] >> lane) & 1;
        if (valid != expect_valid)
          mismatches++;
        if (after && !valid)
          invalid_after[sc]++;
        if (valid) {
          int li, lq, ok = 0;
          for (int pol = 0; pol < 2; pol++)
            if (mh_chan_tx_symbol(sc, pol, symbol, &li, &lq)) {
              int levels[4] = {-3, -1, 1, 3}, gray[4] = {0, 1, 3, 2};
              int hard = io.out_hard[sc * 8 + pol * 4 + lane];
              for (int k = 0; k < 4; k++) {
                int gi = 0, gq = 0, t;
                for (int j = 0; j < 4; j++) {
                  if (levels[j] == li) gi = gray[j];
                  if (levels[j] == lq) gq = gray[j];
                }
                ok |= hard == ((gi << 2) | gq);
                t = li;
                li = -lq;
                lq = t;
              }
              quadrant_ok[sc] += !ok;
            }
          (void)ok;
        }
      }
  }
  CHECK(mismatches == 0, "skew change: %d lanes with the wrong valid", mismatches);
  for (int sc = 0; sc < NUM_SC; sc++) {
    double symbols, errors, bits;
    int gap = d_new[sc] > d_old[sc] ? d_new[sc] - d_old[sc] : 0;
    mh_score_result(1, sc, &symbols, &errors, &bits);
    CHECK(errors == 0.0, "skew sc %d: %.0f errors before the change", sc, errors);
    CHECK(invalid_after[sc] == gap, "skew sc %d: %d invalid lanes after the switch, expected %d", sc, invalid_after[sc],
          gap);
    CHECK(quadrant_ok[sc] == 0, "skew sc %d: %d symbols not matching any quadrant", sc, quadrant_ok[sc]);
  }
}

typedef struct {
  int lock_word[2], losses[2];
  double freq_mean[2], freq_rms[2];
  double ber[2];
} run_result_t;

/* first word of the lock that is still held at the end of the run, -1 if none */
static void track_lock(int word, int locked, int *lock_word, int *losses)
{
  if (locked && *lock_word < 0)
    *lock_word = word;
  if (!locked && *lock_word >= 0) {
    *lock_word = -1;
    (*losses)++;
  }
}

/*
 * Both chains on one channel. Decisions and the frequency error are taken from
 * word LOCK_DEADLINE on, so every scored word lies after the required lock time.
 */
static void run_chains(double snr_db, double linewidth, double offset, int fo_gain, int scored_words, int with_double,
                       int seed, run_result_t *result)
{
  io_t io;
  double sum[2] = {0, 0}, sum2[2] = {0, 0}, bits[2] = {0, 0}, symbols = 0;
  int count = 0;

  memset(result, 0, sizeof *result);
  result->lock_word[0] = result->lock_word[1] = -1;
  mh_chan_init(NUM_SC, seed);
  mh_chan_set("snr_db", snr_db);
  mh_chan_set("linewidth_hz", linewidth);
  mh_chan_set("freq_offset_hz", offset);
  model_start(fo_gain);
  program_taps();
  mh_model_datapath_reset();
  mh_double_init(NUM_SC);
  mh_score_reset(2);
  mh_score_reset(3);

  for (int n = 0; n < LOCK_DEADLINE + scored_words + MH_MODEL_LAG; n++) {
    int w = n - MH_MODEL_LAG;
    chan_word(&io);
    model_step(&io);
    if (with_double)
      double_step(&io);
    if (w < 0)
      continue;
    track_lock(w, io.locked, &result->lock_word[0], &result->losses[0]);
    if (with_double)
      track_lock(w, io.d_locked, &result->lock_word[1], &result->losses[1]);
    if (w < LOCK_DEADLINE)
      continue;

    {
      double error[2] = {freq_mhz(io.freq) - offset / 1e6, io.d_freq * 1.8e3 - offset / 1e6};
      for (int k = 0; k < 2; k++) {
        sum[k] += error[k];
        sum2[k] += error[k] * error[k];
      }
      count++;
    }
    mh_score_word(2, w, NULL, io.out_valid, io.out_hard);
    if (with_double)
      mh_score_word(3, w, NULL, io.d_valid, io.d_hard);
  }

  for (int sc = 0; sc < NUM_SC; sc++) {
    double s, e, b;
    mh_score_result(2, sc, &s, &e, &b);
    bits[0] += b;
    symbols += s;
    mh_score_result(3, sc, &s, &e, &b);
    bits[1] += b;
  }
  for (int k = 0; k < 2; k++) {
    result->freq_mean[k] = count ? sum[k] / count : 0.0;
    result->freq_rms[k] = count ? sqrt(fmax(sum2[k] / count - result->freq_mean[k] * result->freq_mean[k], 0.0)) : 0.0;
    result->ber[k] = symbols > 0 ? bits[k] / (4.0 * symbols) : 1.0;
  }
}

/* lock from every offset of the test plan, with and without the target channel's impairments */
static void test_lock(int fo_gain)
{
  const double offsets[5] = {-100e6, -50e6, 0.0, 50e6, 100e6};
  const double snr[2] = {300.0, TARGET_SNR_DB}, linewidth[2] = {0.0, TARGET_LINEWIDTH_HZ};

  mh_model_init(NUM_SC);

  for (int channel = 0; channel < 2; channel++) {
    printf("lock, %s, FO_GAIN 0x%04X\n", channel ? "150 kHz lasers at Es/N0 14 dB" : "no noise",
           fo_gain >= 0 ? fo_gain : mh_model_shadow_read(0x014) & 0xFFFF);
    printf("  offset MHz  lock word  losses  freq error MHz  rms jitter MHz\n");
    for (int k = 0; k < 5; k++) {
      run_result_t r;
      run_chains(snr[channel], linewidth[channel], offsets[k], fo_gain, LOCK_HOLD_WORDS, 0, 100 + k, &r);
      check_loop_delay(mh_model_word() - 12);
      printf("  %10.0f  %9d  %6d  %14.3f  %14.3f\n", offsets[k] / 1e6, r.lock_word[0], r.losses[0], r.freq_mean[0],
             r.freq_rms[0]);
      CHECK(r.lock_word[0] >= 0 && r.lock_word[0] < LOCK_DEADLINE,
            "offset %.0f MHz, %s: no lock held from before word %d (held from %d)", offsets[k] / 1e6,
            channel ? "target channel" : "no noise", LOCK_DEADLINE, r.lock_word[0]);
      CHECK(fabs(r.freq_mean[0]) < 5.0, "offset %.0f MHz: frequency error %.3f MHz after lock", offsets[k] / 1e6,
            r.freq_mean[0]);
    }
  }
}

/*
 * Two enabled subcarriers with valid gaps leave about one word in 25 without any
 * included term. The loop must still lock and hold it, because such a word keeps the
 * in-band count.
 */
static void test_lock_gaps(void)
{
  const double offsets[2] = {40e6, -40e6};

  printf("lock, subcarriers 0 and 1 with valid gaps at probability 0.2\n");
  printf("  offset MHz  lock word  losses  empty words\n");
  for (int k = 0; k < 2; k++) {
    io_t io;
    int lock_word = -1, losses = 0, empty = 0, words = 0;

    mh_chan_init(NUM_SC, 200 + k);
    mh_chan_set("snr_db", 20.0);
    mh_chan_set("linewidth_hz", TARGET_LINEWIDTH_HZ);
    mh_chan_set("freq_offset_hz", offsets[k]);
    for (int sc = 0; sc < NUM_SC; sc++)
      mh_chan_set_sc(sc, "valid_gap_prob", 0.2);
    model_start(-1);
    mh_model_shadow_write(0x00C, 0x03, 0xF);
    program_taps();
    mh_model_datapath_reset();

    for (int n = 0; n < LOCK_DEADLINE + LOCK_HOLD_WORDS + MH_MODEL_LAG; n++) {
      chan_word(&io);
      model_step(&io);
      if (!io.valid[0] && !io.valid[1])
        empty++;
      if (n >= MH_MODEL_LAG) {
        track_lock(n - MH_MODEL_LAG, io.locked, &lock_word, &losses);
        words++;
      }
    }
    printf("  %10.0f  %9d  %6d  %11d\n", offsets[k] / 1e6, lock_word, losses, empty);
    CHECK(empty > words / 100, "offset %.0f MHz: only %d of %d words have a gap on both subcarriers", offsets[k] / 1e6,
          empty, words);
    CHECK(lock_word >= 0 && lock_word < LOCK_DEADLINE,
          "offset %.0f MHz, valid gaps: no lock held from before word %d (held from %d)", offsets[k] / 1e6, LOCK_DEADLINE,
          lock_word);
  }
}

/* fixed against double chain on the target channel */
static void test_ber(double offset)
{
  run_result_t r;

  run_chains(TARGET_SNR_DB, TARGET_LINEWIDTH_HZ, offset, -1, 6000, 1, 9, &r);
  printf("BER at Es/N0 14 dB, 150 kHz, %.0f MHz: fixed %.4e double %.4e, jitter fixed %.3f double %.3f MHz\n",
         offset / 1e6, r.ber[0], r.ber[1], r.freq_rms[0], r.freq_rms[1]);
  CHECK(r.ber[1] > 5e-3 && r.ber[1] < 3e-2, "%.0f MHz: double BER %.4e out of the expected range", offset / 1e6,
        r.ber[1]);
  CHECK(fabs(r.ber[0] / r.ber[1] - 1.0) < BER_TOLERANCE, "%.0f MHz: fixed BER %.4e not within %.0f%% of double %.4e",
        offset / 1e6, r.ber[0], 100.0 * BER_TOLERANCE, r.ber[1]);
}

/* model overrides given as NAME=VALUE from argument first on */
static int set_options(int argc, char **argv, int first)
{
  for (int k = first; k < argc; k++) {
    char name[64];
    int value;
    if (sscanf(argv[k], "%63[^=]=%i", name, &value) != 2 || mh_model_option(name, value) < 0) {
      fprintf(stderr, "unknown option %s\n", argv[k]);
      return 0;
    }
  }
  return 1;
}

/* mh_model_test ber SNR_DB SCORED_WORDS LINEWIDTH_HZ OFFSET_HZ [FO_GAIN [SEED [OPTION=VALUE ...]]] */
static int ber_program(int argc, char **argv)
{
  double snr = argc > 2 ? atof(argv[2]) : TARGET_SNR_DB;
  int words = argc > 3 ? atoi(argv[3]) : 65536;
  double linewidth = argc > 4 ? atof(argv[4]) : TARGET_LINEWIDTH_HZ;
  double offset = argc > 5 ? atof(argv[5]) : 0.0;
  int fo_gain = argc > 6 ? (int)strtol(argv[6], NULL, 0) : -1;
  int seed = argc > 7 ? atoi(argv[7]) : 9;
  run_result_t r;

  if (!set_options(argc, argv, 8))
    return 2;

  run_chains(snr, linewidth, offset, fo_gain, words, 1, seed, &r);
  printf("snr %.2f dB, %d words from word %d, linewidth %.0f Hz, offset %.0f MHz, FO_GAIN 0x%04X, seed %d\n", snr,
         words, LOCK_DEADLINE, linewidth, offset / 1e6, fo_gain >= 0 ? fo_gain : mh_model_shadow_read(0x014) & 0xFFFF,
         seed);
  for (int k = 0; k < 2; k++)
    printf("  %-6s  lock word %6d  losses %3d  freq error %8.3f MHz  rms jitter %7.3f MHz  BER %.4e\n",
           k ? "double" : "fixed", r.lock_word[k], r.losses[k], r.freq_mean[k], r.freq_rms[k], r.ber[k]);
  printf("  fixed / double %.3f\n", r.ber[0] / r.ber[1]);
  return 0;
}

int main(int argc, char **argv)
{
  if (argc > 1 && !strcmp(argv[1], "ber"))
    return ber_program(argc, argv);

  if (argc > 1 && !strcmp(argv[1], "lock")) {
    if (!set_options(argc, argv, 3))
      return 2;
    test_lock(argc > 2 ? (int)strtol(argv[2], NULL, 0) : -1);
  } else if (argc > 1 && !strcmp(argv[1], "lock_gaps")) {
    test_lock_gaps();
  } else {
    test_units();
    test_lfsr();
    test_pilot_tracker();
    test_pilot_gaps();
    test_pilot_recovery();
    test_weights();
    test_registers();
    test_equalizer();
    test_clean();
    test_skew();
    test_slips();
    test_unit_wavg();
    test_sc_dies();
    test_lock(-1);
    test_lock_gaps();
    test_ber(0.0);
    test_ber(30e6);
  }

  printf("%s: %d failure%s\n", failures ? "FAILED" : "PASSED", failures, failures == 1 ? "" : "s");
  return failures ? 1 : 0;
}
