#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"

static const int quadrant_bits[4] = {0, 2, 3, 1};
static const int bits_quadrant[4] = {0, 3, 1, 2};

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
  p->fill = 0;
  p->fails = 0;
  memset(p->hits, 0, sizeof p->hits);
}

int mh_pilot_check(mh_pilot_t *p, int g, int sync_count, int loss_count)
{
  int sync_need = sync_count > 1 ? sync_count : 1;
  int loss_need = loss_count > 1 ? loss_count : 1;

  /* tracking */
  if (p->sync) {
    int q_p = bits_quadrant[predict(p->s)];
    int r = (int)mh_mod(g - p->kc - q_p, 4);

    p->s = advance(p->s, predict(p->s));
    p->kc = (p->kc + r) & 3;
    p->fails = r ? (p->fails < 15 ? p->fails + 1 : 15) : 0;
    if (p->fails >= loss_need) {
      p->sync = 0;
      p->fill = 0;
      p->fails = 0;
      memset(p->hits, 0, sizeof p->hits);
    }
    return r;
  }

  /* acquisition under the four hypotheses */
  {
    int full = p->fill == 8;
    int found = -1;

    for (int h = 0; h < 4; h++) {
      int decode = quadrant_bits[mh_mod(g - h, 4)];
      if (full) {
        if (decode == predict(p->history[h])) {
          if (found < 0 && p->hits[h] + 1 >= sync_need)
            found = h;
          p->hits[h] = p->hits[h] < 15 ? p->hits[h] + 1 : 15;
        } else {
          p->hits[h] = 0;
        }
      }
      p->history[h] = advance(p->history[h], decode);
    }
    if (!full)
      p->fill++;
    if (found >= 0) {
      p->kc = found;
      p->s = p->history[found];
      p->sync = 1;
    }
  }
  return 0;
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
