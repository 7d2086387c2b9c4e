#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"

static int slice_num_sc = MH_NUM_SC;
static mh_pilot_t slice_pilots[MH_NUM_SC][MH_NUM_POL];

void mh_unit_slice_init(int num_sc)
{
  slice_num_sc = num_sc < 1 ? 1 : (num_sc > MH_NUM_SC ? MH_NUM_SC : num_sc);
  memset(slice_pilots, 0, sizeof slice_pilots);
}

void mh_unit_slice_step(const int *lane_valid, const int *lane_pilot, const int *restart, const int *sym_re,
                        const int *sym_im, const int *phase, const int *soft_scale, int sync_count, int loss_count,
                        int *out_i, int *out_q, int *out_hard, int *kc, int *sync, int *slip)
{
  memset(out_i, 0, 64 * sizeof(int));
  memset(out_q, 0, 64 * sizeof(int));
  memset(out_hard, 0, 64 * sizeof(int));
  memset(kc, 0, 16 * sizeof(int));
  memset(sync, 0, 16 * sizeof(int));
  memset(slip, 0, MH_NUM_SC * sizeof(int));
  for (int sc = 0; sc < slice_num_sc; sc++) {
    slip[sc] = mh_slice_sc(slice_pilots[sc], restart[sc] & 1, lane_valid[sc] & 0xF, lane_pilot[sc] & 0xF,
                           sym_re + sc * 8, sym_im + sc * 8, phase + sc * 4, soft_scale[sc], sync_count, loss_count,
                           out_i + sc * 8, out_q + sc * 8, out_hard + sc * 8);
    for (int pol = 0; pol < MH_NUM_POL; pol++) {
      kc[sc * 2 + pol] = slice_pilots[sc][pol].kc;
      sync[sc * 2 + pol] = slice_pilots[sc][pol].sync;
    }
  }
}
