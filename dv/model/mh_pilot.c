#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"

static const int quadrant_bits[4] = {0, 2, 3, 1};
static const int bits_quadrant[4] = {0, 3, 1, 2};

int mh_pilot_reported(const mh_pilot_t *p) { return p->sync && p->confirm == 8; }

int mh_pilot_quadrant(int re, int im)
{
  if (re >= 0)
    return im >= 0 ? 0 : 3;
  return im >= 0 ? 1 : 2;
}

static int predict(uint32_t s) { return (int)((((s >> 14) ^ (s >> 13)) & 1) << 1 | (((s >> 13) ^ (s >> 12)) & 1)); }

static uint32_t advance(uint32_t s, int bits) { return ((s << 2) | (uint32_t)bits) & 0x7FFF; }

void mh_pilot_reset(mh_pilot_t *p) { memset(p, 0, sizeof *p); }

void mh_pilot_restart(mh_pilot_t *p)
{
  p->sync = 0;
  p->fails = 0;
  p->failure = 0;
  p->recovery = 0;
  p->confirm = 0;
  p->fill = 0;
  memset(p->hits, 0, sizeof p->hits);
}

static uint32_t step(uint32_t s) { return advance(s, predict(s)); }

static int quadrant_of(uint32_t s) { return bits_quadrant[predict(s)]; }

int mh_pilot_check(mh_pilot_t *p, int g, int sync_count, int loss_count)
{
  int sync_need = sync_count > 1 ? sync_count : 1;
  int loss_need = loss_count > 1 ? loss_count : 1;

  /* tracking */
  if (p->sync) {
    int residual = (int)mh_mod(g - p->kc - quadrant_of(p->s), 4);
    int absorbed = (int)mh_mod(g - quadrant_of(p->s), 4);
    int failure_before = p->failure, recovery_before = p->recovery, confirm_before = p->confirm;

    p->s = step(p->s);
    if (residual) {
      p->kc = absorbed;
      p->fails = p->fails < 15 ? p->fails + 1 : 15;
    } else {
      p->fails = 0;
    }
    p->failure = residual != 0;
    p->recovery = !residual && failure_before;
    if (p->confirm < 8)
      p->confirm = residual ? 0 : p->confirm + 1;
    if (residual && (p->fails >= loss_need || (recovery_before && confirm_before < 8)))
      mh_pilot_restart(p);
    return residual && confirm_before == 8;
  }

  /* acquisition under the four hypotheses */
  {
    int full = p->fill == 8;
    int ready[4] = {0};
    int found = -1, qualified = 0;

    for (int h = 0; h < 4; h++) {
      int decode = quadrant_bits[mh_mod(g - h, 4)];
      if (full && decode == predict(p->history[h])) {
        ready[h] = p->hits[h] + 1 >= sync_need;
        p->hits[h] = p->hits[h] < 15 ? p->hits[h] + 1 : 15;
      } else {
        p->hits[h] = 0;
      }
      p->history[h] = advance(p->history[h], decode);
      if (ready[h]) {
        found = h;
        qualified++;
      }
    }
    if (p->fill < 8)
      p->fill++;
    if (qualified == 1) {
      p->kc = found;
      p->s = p->history[found];
      p->sync = 1;
      p->fails = 0;
      p->failure = 0;
      p->recovery = 0;
      p->confirm = 0;
    }
  }
  return 0;
}

void mh_pilot_skip(mh_pilot_t *p)
{
  if (p->sync) {
    p->s = step(p->s);
    p->failure = 0;
    p->recovery = 0;
    return;
  }
  if (p->fill == 8)
    for (int h = 0; h < 4; h++)
      p->history[h] = step(p->history[h]);
  else
    p->fill = 0;
}

void mh_pilot_drop(mh_pilot_t *p)
{
  p->fill = 0;
  memset(p->hits, 0, sizeof p->hits);
}

void mh_pilot_correct(int re, int im, int kc, int *out_re, int *out_im)
{
  switch (kc & 3) {
  case 0: *out_re = re; *out_im = im; break;
  case 1: *out_re = im; *out_im = -re; break;
  case 2: *out_re = -re; *out_im = -im; break;
  default: *out_re = -im; *out_im = re; break;
  }
}

int mh_slice_sc(mh_pilot_t *pol_state, int restart, int qualified, int lane_valid, int lane_pilot, const int *sym_re,
                const int *sym_im, const int *phase, int soft_scale, int sync_count, int loss_count, int *out_i,
                int *out_q, int *out_hard)
{
  int rot_re[MH_NUM_POL * MH_NUM_LANES], rot_im[MH_NUM_POL * MH_NUM_LANES];
  int kc_before[MH_NUM_POL], pilot_lane = -1, slip = 0;

  if (restart)
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      mh_pilot_restart(&pol_state[pol]);

  for (int lane = 0; lane < MH_NUM_LANES; lane++) {
    for (int pol = 0; pol < MH_NUM_POL; pol++) {
      int k = pol * MH_NUM_LANES + lane;
      mh_model_derotate(sym_re[k], sym_im[k], phase[lane], &rot_re[k], &rot_im[k]);
    }
    if (pilot_lane < 0 && ((lane_pilot >> lane) & 1))
      pilot_lane = lane;
  }

  for (int pol = 0; pol < MH_NUM_POL; pol++) {
    kc_before[pol] = pol_state[pol].kc;
    if (pilot_lane >= 0 && !qualified && !pol_state[pol].sync) {
      mh_pilot_drop(&pol_state[pol]);
    } else if (pilot_lane >= 0 && ((lane_valid >> pilot_lane) & 1)) {
      int k = pol * MH_NUM_LANES + pilot_lane;
      slip |= mh_pilot_check(&pol_state[pol], mh_pilot_quadrant(rot_re[k], rot_im[k]), sync_count, loss_count);
    } else if (pilot_lane >= 0) {
      mh_pilot_skip(&pol_state[pol]);
    }
  }

  for (int lane = 0; lane < MH_NUM_LANES; lane++)
    for (int pol = 0; pol < MH_NUM_POL; pol++) {
      int k = pol * MH_NUM_LANES + lane;
      int kc = pilot_lane >= 0 && lane >= pilot_lane ? pol_state[pol].kc : kc_before[pol];
      int re, im;
      mh_pilot_correct(rot_re[k], rot_im[k], kc, &re, &im);
      mh_model_slice_decide(re, im, soft_scale, &out_i[k], &out_q[k], &out_hard[k]);
      if (!((lane_valid >> lane) & 1))
        out_i[k] = out_q[k] = out_hard[k] = 0;
    }
  return slip;
}
