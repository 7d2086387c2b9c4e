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

void mh_unit_slice_step(const int *lane_valid, const int *lane_pilot, const int *restart, const int *qualified,
                        const int *live, const int *sym_re, const int *sym_im, const int *phase, const int *soft_scale,
                        int sync_count, int loss_count, int *out_i, int *out_q, int *out_hard, int *kc, int *sync,
                        int *slip)
{
  memset(out_i, 0, 64 * sizeof(int));
  memset(out_q, 0, 64 * sizeof(int));
  memset(out_hard, 0, 64 * sizeof(int));
  memset(kc, 0, 16 * sizeof(int));
  memset(sync, 0, 16 * sizeof(int));
  memset(slip, 0, MH_NUM_SC * sizeof(int));
  (void)live;
  for (int sc = 0; sc < slice_num_sc; sc++) {
    slip[sc] = mh_slice_sc(slice_pilots[sc], restart[sc] & 1, qualified[sc] & 1, lane_valid[sc] & 0xF,
                           lane_pilot[sc] & 0xF, sym_re + sc * 8, sym_im + sc * 8, phase + sc * 4, soft_scale[sc],
                           sync_count, loss_count, out_i + sc * 8, out_q + sc * 8, out_hard + sc * 8);
    for (int pol = 0; pol < MH_NUM_POL; pol++) {
      kc[sc * 2 + pol] = slice_pilots[sc][pol].kc;
      sync[sc * 2 + pol] = slice_pilots[sc][pol].sync;
    }
  }
}

#define UNIT_RING 128

typedef struct {
  int valid[MH_NUM_SC];
  int pilot[MH_NUM_SC];
  int u[MH_NUM_SC];
  int quality[MH_NUM_SC];
  mh_cfg_t cfg;
} unit_block_t;

typedef struct {
  int locked;
  int acquiring[MH_NUM_SC];
  int restore[MH_NUM_SC];
} unit_clock_t;

static mh_wavg_t unit_wavg;
static unit_block_t unit_blocks[UNIT_RING];
static unit_clock_t unit_clocks[UNIT_RING];
static int unit_num_sc, unit_next, unit_u[MH_NUM_SC];
static int unit_commit_word = -1;
static mh_cfg_t unit_commit_cfg;
static int unit_skew[MH_NUM_SC], unit_first[MH_NUM_SC];
static skew_restart_t unit_switch[MH_NUM_SC];

static int unit_locked(void *context, int clock)
{
  (void)context;
  return clock >= 0 ? unit_clocks[clock % UNIT_RING].locked : 0;
}

static int unit_acquiring(void *context, int clock, int sc)
{
  (void)context;
  return clock >= 0 ? unit_clocks[clock % UNIT_RING].acquiring[sc] : 0;
}

static int unit_restore(void *context, int clock, int sc)
{
  (void)context;
  return clock >= 0 ? unit_clocks[clock % UNIT_RING].restore[sc] : 0;
}

/* skew of the configuration of input word clock - 1, which a pending commit sets from its word on */
static int unit_skew_at(void *context, int clock, int sc)
{
  int word = clock - 1;
  (void)context;
  if (word < 0)
    return 0;
  if (unit_commit_word >= 0 && word >= unit_commit_word)
    return unit_commit_cfg.skew[sc];
  if (word >= unit_next)
    word = unit_next - 1;
  return unit_blocks[word % UNIT_RING].cfg.skew[sc];
}

static const mh_wavg_io_t unit_io = {0, unit_locked, unit_acquiring, unit_restore, 0, unit_skew_at};

void mh_unit_wavg_init(int num_sc)
{
  unit_num_sc = num_sc < 1 ? 1 : (num_sc > MH_NUM_SC ? MH_NUM_SC : num_sc);
  mh_wavg_reset(&unit_wavg, unit_num_sc);
  memset(unit_blocks, 0, sizeof unit_blocks);
  memset(unit_clocks, 0, sizeof unit_clocks);
  memset(unit_u, 0, sizeof unit_u);
  memset(unit_switch, 0, sizeof unit_switch);
  unit_next = 0;
  unit_commit_word = -1;
}

void mh_unit_wavg_commit(int word)
{
  unit_commit_word = word;
  mh_regs_decode(&unit_commit_cfg);
}

void mh_unit_wavg_step(const int *valid, const int *index, const int *quality, const int *pilot, int locked,
                       const int *acquiring, const int *restore, int *lane_valid, int *phase, int *lane_pilot,
                       int *restart, int *weight, int *failed, int *offset, int *snr, int *reference,
                       int *phase_valid)
{
  int n = unit_next++;
  int out = n - 7;
  unit_block_t *b = &unit_blocks[n % UNIT_RING];
  unit_clock_t *c = &unit_clocks[(n + 21) % UNIT_RING];
  mh_wavg_word_t *aw = mh_wavg_word(&unit_wavg, n);
  const mh_wavg_status_t *status;

  if (n == 0 || n == unit_commit_word) {
    if (n == 0 && unit_commit_word != 0)
      mh_regs_decode(&b->cfg);
    else
      b->cfg = unit_commit_cfg;
  } else {
    b->cfg = unit_blocks[(n - 1) % UNIT_RING].cfg;
  }
  c->locked = locked;
  for (int sc = 0; sc < MH_NUM_SC; sc++) {
    c->acquiring[sc] = sc < unit_num_sc && acquiring[sc];
    c->restore[sc] = sc < unit_num_sc && restore[sc];
  }

  /* unwrap */
  for (int sc = 0; sc < unit_num_sc; sc++) {
    b->valid[sc] = valid[sc] & 1;
    b->pilot[sc] = pilot[sc] & 0xF;
    b->quality[sc] = quality[sc];
    if (b->valid[sc])
      unit_u[sc] = mh_model_unwrap(unit_u[sc], index[sc]);
    b->u[sc] = unit_u[sc];
  }

  /* skew */
  memset(aw, 0, sizeof *aw);
  aw->cfg = b->cfg;
  aw->commit = n == 0 || n == unit_commit_word;
  for (int sc = 0; sc < unit_num_sc; sc++) {
    if (n == 0) {
      unit_skew[sc] = b->cfg.skew[sc];
      unit_first[sc] = 0;
      unit_switch[sc].active = 0;
    } else if (n == unit_commit_word && b->cfg.skew[sc] != unit_blocks[(n - 1) % UNIT_RING].cfg.skew[sc]) {
      unit_switch[sc].active = 1;
      unit_switch[sc].word = n;
      unit_switch[sc].d_old = unit_blocks[(n - 1) % UNIT_RING].cfg.skew[sc];
      unit_switch[sc].d_new = b->cfg.skew[sc];
    }
    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      int position = 4 * n + lane, symbol;
      unit_block_t *src;
      if (unit_switch[sc].active && position >= 4 * unit_switch[sc].word + unit_switch[sc].d_old) {
        unit_skew[sc] = unit_switch[sc].d_new;
        unit_first[sc] = 4 * unit_switch[sc].word;
        unit_switch[sc].active = 0;
        aw->restart[sc] = 1;
      }
      symbol = position - unit_skew[sc];
      if (symbol < 0)
        continue;
      src = &unit_blocks[(symbol >> 2) % UNIT_RING];
      aw->u[sc][lane] = src->u[sc];
      aw->quality[sc][lane] = src->quality[sc];
      if (symbol < unit_first[sc])
        continue;
      aw->pilot[sc] |= ((src->pilot[sc] >> (symbol & 3)) & 1) << lane;
      if (src->valid[sc])
        aw->lane_valid[sc] |= 1 << lane;
    }
  }

  mh_wavg_run(&unit_wavg, n + 21, &unit_io);

  status = mh_wavg_status(&unit_wavg, n + 22);
  for (int sc = 0; sc < MH_NUM_SC; sc++) {
    mh_wavg_word_t *ow = out >= 0 ? mh_wavg_word(&unit_wavg, out) : 0;
    int live = ow && sc < unit_num_sc;
    lane_valid[sc] = live ? ow->lane_valid[sc] : 0;
    lane_pilot[sc] = live ? ow->pilot[sc] : 0;
    restart[sc] = live ? ow->restart[sc] : 0;
    for (int lane = 0; lane < MH_NUM_LANES; lane++)
      phase[sc * 4 + lane] = live ? ow->phase[sc][lane] : 0;
    weight[sc] = status->weight[sc];
    failed[sc] = status->failed[sc];
    offset[sc] = status->offset[sc];
    snr[sc] = status->snr[sc];
  }
  *reference = status->reference;
  *phase_valid = status->phase_valid;
}
