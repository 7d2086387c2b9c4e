#include <math.h>
#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"

static const int cordic_atan[8] = {8192, 4836, 2555, 1297, 651, 326, 163, 81};
static int phasor_table[1024];
static int fd_sym_shift = 1, fd_diff_shift = 6, fd_sq_shift = 9, fd_quad_shift = 5, fd_round = 1;
static int phasor_ready;
static int fo_clear_r = 1;

static void phasor_build(void)
{
  for (int r = 0; r < 1024; r++)
    phasor_table[r] = (int)floor(1023.0 * cos(2.0 * M_PI * (r + 0.5) / 4096.0) + 0.5);
  phasor_ready = 1;
}

int mh_model_phasor_entry(int r)
{
  if (!phasor_ready)
    phasor_build();
  return phasor_table[r & 1023];
}

void mh_model_phasor(int phase, int *c, int *s)
{
  int q = (phase >> 10) & 3;
  int r = phase & 1023;
  int cv, sv;

  if (!phasor_ready)
    phasor_build();
  cv = phasor_table[r];
  sv = phasor_table[1023 - r];
  switch (q) {
  case 0: *c = cv; *s = sv; break;
  case 1: *c = -sv; *s = cv; break;
  case 2: *c = -cv; *s = -sv; break;
  default: *c = sv; *s = -cv; break;
  }
}

void mh_model_derotate(int re, int im, int phase, int *out_re, int *out_im)
{
  int c, s;

  mh_model_phasor(phase, &c, &s);
  *out_re = (int)mh_round((int64_t)re * c + (int64_t)im * s, 10);
  *out_im = (int)mh_round((int64_t)im * c - (int64_t)re * s, 10);
}

int mh_model_cordic(int x, int y)
{
  int64_t cx = x, cy = y;
  int theta = 0;

  if (cx < 0) {
    int64_t tx = cx;
    if (cy >= 0) {
      cx = cy;
      cy = -tx;
      theta = 16384;
    } else {
      cx = -cy;
      cy = tx;
      theta = -16384;
    }
  }
  for (int i = 0; i < 8; i++) {
    int64_t nx, ny;
    if (cy >= 0) {
      nx = cx + mh_asr(cy, i);
      ny = cy - mh_asr(cx, i);
      theta += cordic_atan[i];
    } else {
      nx = cx - mh_asr(cy, i);
      ny = cy + mh_asr(cx, i);
      theta -= cordic_atan[i];
    }
    cx = nx;
    cy = ny;
  }
  return theta;
}

int mh_model_option(const char *name, int value)
{
  int *option = 0;
  int old;

  if (!strcmp(name, "fd_sym_shift")) option = &fd_sym_shift;
  else if (!strcmp(name, "fd_diff_shift")) option = &fd_diff_shift;
  else if (!strcmp(name, "fd_sq_shift")) option = &fd_sq_shift;
  else if (!strcmp(name, "fd_quad_shift")) option = &fd_quad_shift;
  else if (!strcmp(name, "fd_round")) option = &fd_round;
  else if (!strcmp(name, "fo_clear_r")) option = &fo_clear_r;
  if (!option)
    return -1;
  old = *option;
  if (value >= 0)
    *option = value;
  return old;
}

static int64_t fd_shift(int64_t v, int s) { return fd_round ? mh_round(v, s) : mh_asr(v, s); }

int mh_model_fd_quantize(int v)
{
  int q = (int)fd_shift(v, fd_sym_shift);
  return q > 127 ? 127 : (q < -127 ? -127 : q);
}

void mh_model_fd_term(int q_re, int q_im, int prev_re, int prev_im, int *t_re, int *t_im)
{
  int64_t d_re = (int64_t)q_re * prev_re + (int64_t)q_im * prev_im;
  int64_t d_im = (int64_t)q_im * prev_re - (int64_t)q_re * prev_im;
  int64_t d1_re = fd_shift(d_re, fd_diff_shift), d1_im = fd_shift(d_im, fd_diff_shift);
  int64_t s1_re = fd_shift(d1_re * d1_re - d1_im * d1_im, fd_sq_shift);
  int64_t s1_im = fd_shift(2 * d1_re * d1_im, fd_sq_shift);

  *t_re = (int)fd_shift(s1_re * s1_re - s1_im * s1_im, fd_quad_shift);
  *t_im = (int)fd_shift(2 * s1_re * s1_im, fd_quad_shift);
}

static int qam_level(int v)
{
  if (v < -128)
    return -192;
  if (v < 0)
    return -64;
  if (v < 128)
    return 64;
  return 192;
}

static int bps_error(int v)
{
  int a = v - qam_level(v);
  if (a < 0)
    a = -a;
  return a > 127 ? 127 : a;
}

int mh_model_bps_distance(int b, int x_re, int x_im, int y_re, int y_im)
{
  int phase = (int)mh_mod((b - 8) * 64, 4096);
  int rx_re, rx_im, ry_re, ry_im;
  int a0, a1, a2, a3;

  mh_model_derotate(x_re, x_im, phase, &rx_re, &rx_im);
  mh_model_derotate(y_re, y_im, phase, &ry_re, &ry_im);
  a0 = bps_error(rx_re);
  a1 = bps_error(rx_im);
  a2 = bps_error(ry_re);
  a3 = bps_error(ry_im);
  return (a0 * a0 + a1 * a1 + a2 * a2 + a3 * a3) >> 4;
}

void mh_model_bps_window(const int *half_sums, int *index, int *quality)
{
  int best = -1, best_sum = 0;

  for (int b = 0; b < MH_NUM_PHASES; b++) {
    int sum = 0;
    for (int h = 0; h < 16; h++)
      sum += half_sums[h * MH_NUM_PHASES + b];
    if (best < 0 || sum < best_sum) {
      best = b;
      best_sum = sum;
    }
  }
  *index = best;
  *quality = best_sum;
}

int mh_model_unwrap(int u, int index)
{
  int t = (index - 8) * 64;
  return (int)mh_mod(u + (mh_mod(t - u + 512, 1024) - 512), 4096);
}

void mh_model_slice_decide(int re, int im, int soft_scale, int *soft_re, int *soft_im, int *hard)
{
  int comp[2] = {re, im}, soft[2], gray[2];

  for (int k = 0; k < 2; k++) {
    int v = comp[k];
    int level = v < -128 ? 0 : (v < 0 ? 1 : (v < 128 ? 2 : 3));
    int64_t scaled = mh_round((int64_t)v * soft_scale, 7);
    gray[k] = ((level >> 1) << 1) | ((level >> 1) ^ (level & 1));
    soft[k] = (int)(scaled > 127 ? 127 : (scaled < -127 ? -127 : scaled));
  }
  *soft_re = soft[0];
  *soft_im = soft[1];
  *hard = (gray[0] << 2) | gray[1];
}

void mh_model_slice_symbol(int re, int im, int phase, int soft_scale, int *soft_re, int *soft_im, int *hard)
{
  int w_re, w_im;

  mh_model_derotate(re, im, phase, &w_re, &w_im);
  mh_model_slice_decide(w_re, w_im, soft_scale, soft_re, soft_im, hard);
}
