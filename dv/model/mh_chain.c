#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"

#define RING 64
#define HALF_RING 32
#define LAG MH_MODEL_LAG
#define FO_BEHIND 11

typedef struct {
  int valid[MH_NUM_SC];
  int pilot[MH_NUM_SC];
  int x_re[MH_NUM_SC][MH_NUM_POL][MH_SAMPLES];
  int x_im[MH_NUM_SC][MH_NUM_POL][MH_SAMPLES];
  int commit;
  int load;
  mh_cfg_t cfg;

  int y_re[MH_NUM_SC][MH_NUM_POL][MH_NUM_LANES];
  int y_im[MH_NUM_SC][MH_NUM_POL][MH_NUM_LANES];
  int z_re[MH_NUM_SC][MH_NUM_POL][MH_NUM_LANES];
  int z_im[MH_NUM_SC][MH_NUM_POL][MH_NUM_LANES];
  int nco_phase[MH_NUM_LANES];
  int freq;
  int included;
  int sum_re, sum_im;
  int residual;
  int64_t loop_f, loop_r, smooth;
  int locked;
  int gear;

  int bps_index[MH_NUM_SC];
  int bps_quality[MH_NUM_SC];
  int u[MH_NUM_SC];

  int out_symbol[MH_NUM_SC][MH_NUM_LANES];
  int out_lane_valid[MH_NUM_SC];
  int out_lane_pilot[MH_NUM_SC];
  int out_restart[MH_NUM_SC];
  int out_kc[MH_NUM_SC][MH_NUM_POL];
  int out_sync[MH_NUM_SC][MH_NUM_POL];
  int out_reported[MH_NUM_SC][MH_NUM_POL];
  int out_slip[MH_NUM_SC];
  int out_slips[MH_NUM_SC];
} word_state_t;

typedef struct {
  int word;
  int load;
  mh_cfg_t cfg;
} pending_commit_t;


static word_state_t ring[RING];
static int half_sums[HALF_RING][MH_NUM_SC][MH_NUM_PHASES];
static int num_sc = MH_NUM_SC;
static int next_word;

static pending_commit_t pending[4];
static int num_pending;

static uint32_t nco_acc;
static int64_t loop_f, loop_r, smooth;
static int locked, in_band_count, out_band_count;
static int gear, gear_count;
static int prev_q_re[MH_NUM_SC][MH_NUM_POL], prev_q_im[MH_NUM_SC][MH_NUM_POL];
static int word_q_re[MH_NUM_SC][MH_NUM_POL][MH_NUM_LANES], word_q_im[MH_NUM_SC][MH_NUM_POL][MH_NUM_LANES];
static int unwrap_u[MH_NUM_SC];
static int skew_cur[MH_NUM_SC], skew_first_symbol[MH_NUM_SC];
static skew_restart_t skew_switch[MH_NUM_SC];
static mh_pilot_t pilots[MH_NUM_SC][MH_NUM_POL];
static int slip_count[MH_NUM_SC];
static mh_wavg_t wavg;
static int clear_clock[MH_NUM_SC], clear_base[MH_NUM_SC], clear_prev_base[MH_NUM_SC];

static word_state_t *at(int word) { return &ring[mh_mod(word, RING)]; }

void mh_model_init(int sc_count)
{
  num_sc = sc_count < 1 ? 1 : (sc_count > MH_NUM_SC ? MH_NUM_SC : sc_count);
  mh_regs_init(num_sc);
  mh_model_datapath_reset();
}

void mh_model_datapath_reset(void)
{
  memset(ring, 0, sizeof ring);
  memset(half_sums, 0, sizeof half_sums);
  mh_adapt_reset();
  nco_acc = 0;
  loop_f = loop_r = smooth = 0;
  locked = in_band_count = out_band_count = 0;
  gear = gear_count = 0;
  memset(prev_q_re, 0, sizeof prev_q_re);
  memset(prev_q_im, 0, sizeof prev_q_im);
  memset(word_q_re, 0, sizeof word_q_re);
  memset(word_q_im, 0, sizeof word_q_im);
  memset(unwrap_u, 0, sizeof unwrap_u);
  memset(skew_cur, 0, sizeof skew_cur);
  memset(skew_first_symbol, 0, sizeof skew_first_symbol);
  memset(skew_switch, 0, sizeof skew_switch);
  memset(pilots, 0, sizeof pilots);
  memset(slip_count, 0, sizeof slip_count);
  mh_wavg_reset(&wavg, num_sc);
  for (int sc = 0; sc < MH_NUM_SC; sc++) {
    clear_clock[sc] = -1;
    clear_base[sc] = clear_prev_base[sc] = 0;
  }
  num_pending = 0;
  next_word = 0;
}

void mh_model_commit(int word, int load_mask)
{
  for (int i = 0; i < num_pending; i++)
    if (pending[i].word == word) {
      pending[i].load |= load_mask;
      mh_regs_decode(&pending[i].cfg);
      return;
    }
  if (num_pending == 4)
    return;
  pending[num_pending].word = word;
  pending[num_pending].load = load_mask;
  mh_regs_decode(&pending[num_pending].cfg);
  num_pending++;
}

/* input register and configuration of word n */
static void accept_word(int n, const int *valid, const int *pilot, const int *in_i, const int *in_q)
{
  word_state_t *w = at(n);
  int found = 0;

  memset(w, 0, sizeof *w);
  for (int i = 0; i < num_pending; i++)
    if (pending[i].word == n) {
      w->commit = 1;
      w->load = pending[i].load;
      w->cfg = pending[i].cfg;
      pending[i] = pending[--num_pending];
      found = 1;
      break;
    }
  if (n == 0) {
    if (!found)
      mh_regs_decode(&w->cfg);
    w->commit = 1;
    w->load = 0xFF;
  } else if (!found) {
    w->cfg = at(n - 1)->cfg;
  }

  for (int sc = 0; sc < num_sc; sc++) {
    w->valid[sc] = valid[sc] ? 1 : 0;
    w->pilot[sc] = pilot[sc] & 0xF;
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      for (int k = 0; k < MH_SAMPLES; k++) {
        int idx = sc * 16 + pol * 8 + k;
        w->x_re[sc][pol][k] = w->valid[sc] ? (int)mh_sat(in_i[idx], 10) : 0;
        w->x_im[sc][pol][k] = w->valid[sc] ? (int)mh_sat(in_q[idx], 10) : 0;
      }
  }
}

/* mh_eq_adapt load and mh_eq butterfly of word m */
static void equalize(int m)
{
  word_state_t *w = at(m);
  word_state_t *prev = at(m - 1);
  word_state_t *next = at(m + 1);

  for (int sc = 0; sc < num_sc; sc++) {
    int h_re[MH_NUM_COEF], h_im[MH_NUM_COEF];
    int xs_re[MH_NUM_POL][24], xs_im[MH_NUM_POL][24];

    mh_adapt_taps(m, sc, (w->load >> sc) & 1, &w->cfg, h_re, h_im);

    for (int pol = 0; pol < MH_NUM_POL; pol++)
      for (int k = 0; k < MH_SAMPLES; k++) {
        xs_re[pol][k] = m > 0 ? prev->x_re[sc][pol][k] : 0;
        xs_im[pol][k] = m > 0 ? prev->x_im[sc][pol][k] : 0;
        xs_re[pol][k + 8] = w->x_re[sc][pol][k];
        xs_im[pol][k + 8] = w->x_im[sc][pol][k];
        xs_re[pol][k + 16] = next->x_re[sc][pol][k];
        xs_im[pol][k + 16] = next->x_im[sc][pol][k];
      }

    for (int out = 0; out < MH_NUM_POL; out++)
      for (int lane = 0; lane < MH_NUM_LANES; lane++) {
        int64_t acc_re = 0, acc_im = 0;
        int j = 8 + 2 * lane;
        for (int in = 0; in < MH_NUM_POL; in++) {
          int row = out * 2 + in;
          for (int t = 0; t < MH_NUM_TAPS; t++) {
            int c_re = h_re[row * MH_NUM_TAPS + t], c_im = h_im[row * MH_NUM_TAPS + t];
            int x_re = xs_re[in][j + 3 - t], x_im = xs_im[in][j + 3 - t];
            acc_re += (int64_t)c_re * x_re - (int64_t)c_im * x_im;
            acc_im += (int64_t)c_re * x_im + (int64_t)c_im * x_re;
          }
        }
        w->y_re[sc][out][lane] = (int)mh_sat(mh_round(acc_re, 10), 12);
        w->y_im[sc][out][lane] = (int)mh_sat(mh_round(acc_im, 10), 12);
      }
  }
}

/* mh_fo derotation, detector, angle and loop filter of word m */
static void frequency_loop(int m)
{
  word_state_t *w = at(m);
  word_state_t *prev = at(m - 1);
  const mh_cfg_t *cfg = &w->cfg;
  int f = m >= 14 ? (int)mh_asr(at(m - 14)->loop_f, 8) : 0;
  int64_t sum_re = 0, sum_im = 0;
  int included = 0;
  int in_band = 0;
  int excluded = m >= 6 && at(m - 6)->locked ? mh_wavg_failed(&wavg, m + 12) : 0;
  int four = m >= 11 && at(m - 11)->locked;

  for (int lane = 0; lane < MH_NUM_LANES; lane++)
    w->nco_phase[lane] = (int)(((nco_acc + (uint32_t)(lane * f) + 2048u) & 0xFFFFFFu) >> 12);
  w->freq = f;

  for (int sc = 0; sc < num_sc; sc++)
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      for (int lane = 0; lane < MH_NUM_LANES; lane++) {
        int re, im;
        mh_model_derotate(w->y_re[sc][pol][lane], w->y_im[sc][pol][lane], w->nco_phase[lane], &re, &im);
        w->z_re[sc][pol][lane] = (int)mh_sat(re, 12);
        w->z_im[sc][pol][lane] = (int)mh_sat(im, 12);
      }

  /* one-symbol difference while unlocked, four symbols (lane l of the previous word) in lock */
  for (int sc = 0; sc < num_sc; sc++)
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      for (int lane = 0; lane < MH_NUM_LANES; lane++) {
        int q_re = mh_model_fd_quantize(w->z_re[sc][pol][lane]);
        int q_im = mh_model_fd_quantize(w->z_im[sc][pol][lane]);
        int prev_valid = lane == 0 || four ? (m > 0 && prev->valid[sc]) : w->valid[sc];
        int earlier_re = four ? word_q_re[sc][pol][lane] : prev_q_re[sc][pol];
        int earlier_im = four ? word_q_im[sc][pol][lane] : prev_q_im[sc][pol];
        if (cfg->enable[sc] && w->valid[sc] && prev_valid && !((excluded >> sc) & 1)) {
          int t_re, t_im;
          mh_model_fd_term(q_re, q_im, earlier_re, earlier_im, &t_re, &t_im);
          sum_re += t_re;
          sum_im += t_im;
          included = 1;
        }
        prev_q_re[sc][pol] = q_re;
        prev_q_im[sc][pol] = q_im;
        word_q_re[sc][pol][lane] = q_re;
        word_q_im[sc][pol][lane] = q_im;
      }

  w->included = included;
  w->sum_re = (int)sum_re;
  w->sum_im = (int)sum_im;
  w->residual = 0;
  if (included) {
    int angle = mh_model_cordic((int)sum_re, (int)sum_im);
    int e = four ? (int)mh_asr(angle, 2) : angle;
    int kp = locked ? (gear < cfg->trk_kp ? gear : cfg->trk_kp) : cfg->acq_kp;
    int ki = locked ? cfg->trk_ki : cfg->acq_ki;
    int64_t band = (int64_t)cfg->lock_band << 6;
    w->residual = e;
    loop_r = mh_sat(loop_r + mh_asr((int64_t)e * (1 << 10), ki), 32);
    loop_f = mh_sat(loop_f + mh_asr((int64_t)e * (1 << 14), kp) + mh_asr(loop_r, 8), 32);
    smooth = smooth + mh_asr(((int64_t)e * 64) - smooth, 6);
    in_band = smooth <= band && smooth >= -band;
  }
  {
    int count = cfg->lock_count ? cfg->lock_count : 1;
    int locked_before = locked;

    /* lock counters */
    if (in_band) {
      in_band_count = in_band_count < count ? in_band_count + 1 : count;
      out_band_count = 0;
      if (in_band_count == count) {
        if (!locked && mh_model_option("fo_clear_r", -1) > 0)
          loop_r = 0;
        locked = 1;
      }
    } else {
      out_band_count = out_band_count < count ? out_band_count + 1 : count;

      /* a word without terms keeps the in-band count until the loop drops lock */
      if (out_band_count == count) {
        in_band_count = 0;
        locked = 0;
      } else if (included) {
        in_band_count = 0;
      }
    }

    /* gear shift of the proportional gain */
    if (!locked_before) {
      gear = cfg->acq_kp;
      gear_count = 0;
    } else if (included && gear < cfg->trk_kp && ++gear_count == 1 << gear) {
      gear++;
      gear_count = 0;
    }
  }
  w->gear = gear;
  w->loop_f = loop_f;
  w->loop_r = loop_r;
  w->smooth = smooth;
  w->locked = locked;

  nco_acc = (nco_acc + 4u * (uint32_t)f) & 0xFFFFFFu;
}

/* word m as mh_eq_adapt takes it */
static void adapt_word(int m)
{
  word_state_t *w = at(m);

  for (int sc = 0; sc < num_sc; sc++) {
    mh_adapt_in_t in;
    in.valid = w->valid[sc];
    memcpy(in.x_re, w->x_re[sc], sizeof in.x_re);
    memcpy(in.x_im, w->x_im[sc], sizeof in.x_im);
    for (int pol = 0; pol < MH_NUM_POL; pol++) {
      in.y_re[pol] = w->y_re[sc][pol][0];
      in.y_im[pol] = w->y_im[sc][pol][0];
      memcpy(in.z_re[pol], w->z_re[sc][pol], sizeof in.z_re[pol]);
      memcpy(in.z_im[pol], w->z_im[sc][pol], sizeof in.z_im[pol]);
    }
    in.nco_phase = w->nco_phase[0];
    mh_adapt_word(m, sc, &in, w->locked);
  }
}

/* mh_bps distances of word m, then the window and unwrap of block m - 4 */
static void phase_search(int m)
{
  word_state_t *w = at(m);
  int block = m - 4;

  for (int sc = 0; sc < num_sc; sc++)
    for (int h = 0; h < 2; h++)
      for (int b = 0; b < MH_NUM_PHASES; b++) {
        int sum = 0;
        if (w->valid[sc])
          for (int lane = 2 * h; lane < 2 * h + 2; lane++)
            sum += mh_model_bps_distance(b, w->z_re[sc][0][lane], w->z_im[sc][0][lane], w->z_re[sc][1][lane],
                                         w->z_im[sc][1][lane]);
        half_sums[mh_mod(2 * m + h, HALF_RING)][sc][b] = sum;
      }

  if (block < 0)
    return;
  for (int sc = 0; sc < num_sc; sc++) {
    word_state_t *blk = at(block);
    int window[16 * MH_NUM_PHASES];
    for (int k = 0; k < 16; k++) {
      int half = 2 * block - 7 + k;
      for (int b = 0; b < MH_NUM_PHASES; b++)
        window[k * MH_NUM_PHASES + b] = half < 0 ? 0 : half_sums[mh_mod(half, HALF_RING)][sc][b];
    }
    mh_model_bps_window(window, &blk->bps_index[sc], &blk->bps_quality[sc]);
    mh_adapt_block(block, sc, blk->bps_index[sc]);
    if (blk->valid[sc])
      unwrap_u[sc] = mh_model_unwrap(unwrap_u[sc], blk->bps_index[sc]);
    blk->u[sc] = unwrap_u[sc];
  }
}

/* adaptation state at the mh_wavg input in a clock */
static int wavg_acquiring(int clock, int sc)
{
  return mh_adapt_acquiring(clock, sc) > 0;
}

static int wavg_restore(int clock, int sc)
{
  return mh_adapt_restore(clock, sc) > 0;
}

static void io_failed(void *context, int clock, int sc, int failed)
{
  (void)context;
  mh_adapt_failed(clock, sc, failed);
}

/* The lock flag that mh_wavg reads in clock t is the one after word t - 18. */
static int io_locked(void *context, int clock)
{
  (void)context;
  return clock >= 18 ? at(clock - 18)->locked : 0;
}

static int io_acquiring(void *context, int clock, int sc)
{
  (void)context;
  return wavg_acquiring(clock, sc);
}

static int io_restore(void *context, int clock, int sc)
{
  (void)context;
  return wavg_restore(clock, sc);
}

/* the active configuration in clock t is that of the commits up to input word t - 1 */
static int io_skew(void *context, int clock, int sc)
{
  (void)context;
  return clock >= 1 ? at(clock - 1)->cfg.skew[sc] : 0;
}

static const mh_wavg_io_t chain_io = {0, io_locked, io_acquiring, io_restore, io_failed, io_skew};

/* mh_slice of output word w */
static void slice_word(int w, int *out_valid, int *out_pilot, int *out_i, int *out_q, int *out_hard)
{
  word_state_t *ow = at(w);
  mh_wavg_word_t *aw = mh_wavg_word(&wavg, w);

  for (int sc = 0; sc < num_sc; sc++) {
    int sym_re[MH_NUM_POL * MH_NUM_LANES], sym_im[MH_NUM_POL * MH_NUM_LANES];
    int slip;

    out_valid[sc] = ow->out_lane_valid[sc];
    out_pilot[sc] = ow->out_lane_pilot[sc];
    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      int symbol = ow->out_symbol[sc][lane];
      word_state_t *src = at(symbol >> 2);
      for (int pol = 0; pol < MH_NUM_POL; pol++) {
        sym_re[pol * MH_NUM_LANES + lane] = symbol >= 0 ? src->z_re[sc][pol][symbol & 3] : 0;
        sym_im[pol * MH_NUM_LANES + lane] = symbol >= 0 ? src->z_im[sc][pol][symbol & 3] : 0;
      }
    }
    slip = mh_slice_sc(pilots[sc], ow->out_restart[sc], aw->qualified[sc], out_valid[sc], out_pilot[sc], sym_re, sym_im, aw->phase[sc],
                       ow->cfg.soft_scale[sc], ow->cfg.sync_count, ow->cfg.loss_count, out_i + sc * 8, out_q + sc * 8,
                       out_hard + sc * 8);
    if (slip && slip_count[sc] < 65535)
      slip_count[sc]++;
    for (int pol = 0; pol < MH_NUM_POL; pol++) {
      ow->out_kc[sc][pol] = pilots[sc][pol].kc;
      ow->out_sync[sc][pol] = pilots[sc][pol].sync;
      ow->out_reported[sc][pol] = mh_pilot_reported(&pilots[sc][pol]);
    }
    ow->out_slip[sc] = slip;
    ow->out_slips[sc] = slip_count[sc];
  }
}

/* mh_align skew of output word w, handed to mh_wavg */
static void align_word(int w)
{
  word_state_t *ow = at(w);
  mh_wavg_word_t *aw = mh_wavg_word(&wavg, w);

  memset(aw, 0, sizeof *aw);
  aw->cfg = ow->cfg;
  aw->commit = ow->commit;
  for (int sc = 0; sc < num_sc; sc++) {
    ow->out_restart[sc] = 0;
    ow->out_lane_valid[sc] = 0;
    ow->out_lane_pilot[sc] = 0;
    if (w == 0) {
      skew_cur[sc] = ow->cfg.skew[sc];
      skew_first_symbol[sc] = 0;
      skew_switch[sc].active = 0;
    } else if (ow->commit && ow->cfg.skew[sc] != at(w - 1)->cfg.skew[sc]) {
      skew_switch[sc].active = 1;
      skew_switch[sc].word = w;
      skew_switch[sc].d_old = at(w - 1)->cfg.skew[sc];
      skew_switch[sc].d_new = ow->cfg.skew[sc];
    }

    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      int64_t position = 4 * (int64_t)w + lane;
      int64_t symbol;
      word_state_t *src;

      if (skew_switch[sc].active && position >= 4 * (int64_t)skew_switch[sc].word + skew_switch[sc].d_old) {
        skew_cur[sc] = skew_switch[sc].d_new;
        skew_first_symbol[sc] = 4 * skew_switch[sc].word;
        skew_switch[sc].active = 0;
        ow->out_restart[sc] = 1;
      }
      symbol = position - skew_cur[sc];
      ow->out_symbol[sc][lane] = (int)symbol;
      if (symbol < 0)
        continue;
      src = at((int)(symbol >> 2));
      aw->u[sc][lane] = src->u[sc];
      aw->quality[sc][lane] = src->bps_quality[sc];
      if (symbol < skew_first_symbol[sc])
        continue;
      aw->pilot[sc] |= ((src->pilot[sc] >> (symbol & 3)) & 1) << lane;
      if (src->valid[sc])
        aw->lane_valid[sc] |= 1 << lane;
    }
    ow->out_lane_valid[sc] = ow->cfg.enable[sc] ? aw->lane_valid[sc] : 0;
    ow->out_lane_pilot[sc] = aw->pilot[sc];
    aw->restart[sc] = ow->out_restart[sc];
  }
}

/*
 * One step is one clock T in which input word T is accepted. mh_wavg runs up to
 * clock T because its acquiring and restore inputs in a clock depend on the commit
 * loads up to that clock. The frequency detector of word m needs the failed flags
 * of clock m + 12, so it runs 11 words behind, and the output word that needs
 * mh_wavg up to clock T is word T - 28.
 */
void mh_model_step(const int *valid, const int *pilot, const int *in_i, const int *in_q, int *out_valid,
                   int *out_pilot, int *out_i, int *out_q, int *out_hard, int *fo_locked, int *fo_freq)
{
  int n = next_word++;
  int detected = n - FO_BEHIND;
  int w = n - LAG;

  accept_word(n, valid, pilot, in_i, in_q);
  if (n >= 1)
    equalize(n - 1);
  mh_wavg_run(&wavg, n, &chain_io);
  if (detected >= 0) {
    frequency_loop(detected);
    adapt_word(detected);
    phase_search(detected);
  }
  if (detected - 4 >= 0)
    align_word(detected - 4);

  mh_clear_outputs(out_valid, out_pilot, out_i, out_q, out_hard);
  *fo_locked = 0;
  *fo_freq = 0;
  if (w < 0)
    return;
  slice_word(w, out_valid, out_pilot, out_i, out_q, out_hard);
  *fo_locked = at(w)->locked;
  *fo_freq = (int)mh_asr(at(w)->loop_f, 8);
}

int mh_model_word(void) { return next_word; }

/*
 * A COUNT_CLEAR write in clock c leaves in SC_SLIPS the pulses from clock c on,
 * which are those of output words from c - 33 on.
 */
void mh_chain_count_clear(int mask)
{
  int c = next_word, o = c - 34;

  for (int sc = 0; sc < num_sc; sc++)
    if ((mask >> sc) & 1) {
      clear_prev_base[sc] = clear_base[sc];
      clear_base[sc] = o >= 0 ? at(o)->out_slips[sc] : 0;
      clear_clock[sc] = c;
    }
}

/*
 * Status paths are taken to be one register between the unit and the read data:
 * a read in clock t returns the mh_wavg state held in clock t - 1 and the pilot
 * state of output words up to t - 34, whose state is new in clock o + 33.
 */
int mh_model_read(int addr, int word)
{
  int t = word, value = -1;
  const mh_wavg_status_t *status;
  int o = t - 34;

  if (t < 1 || t > next_word || t - 1 > wavg.clock - 1)
    return -1;
  status = mh_wavg_status(&wavg, t - 1);

  if (addr == 0x008) {
    value = (t >= 19 ? at(t - 19)->locked : 0) | status->phase_valid << 2 | (status->reference & 7) << 4;
  } else if (addr == 0x01C) {
    value = t >= 19 ? (int)(mh_asr(at(t - 19)->loop_f, 8) & 0xFFFFFF) : 0;
  } else if (addr >= 0x100 && addr < 0x100 + 0x20 * num_sc) {
    int sc = (addr - 0x100) >> 5, reg = addr & 0x1F;
    int sync_x = o >= 0 ? at(o)->out_reported[sc][0] : 0, sync_y = o >= 0 ? at(o)->out_reported[sc][1] : 0;
    switch (reg) {
    case 0x04:
      value = status->failed[sc] << 4 | at(t - 1)->cfg.enable[sc] << 5 | sync_x << 6 | sync_y << 7 |
              (status->reference == sc) << 8;
      break;
    case 0x08: value = status->snr[sc]; break;
    case 0x0C: value = status->weight[sc]; break;
    case 0x10:
      value = (o >= 0 ? at(o)->out_slips[sc] : 0) - (t - 1 >= clear_clock[sc] ? clear_base[sc] : clear_prev_base[sc]);
      break;
    case 0x18: value = status->offset[sc]; break;
    default: break;
    }
  }
  {
    int adapt = mh_adapt_read(addr, word);
    if (adapt != -1)
      value = value == -1 ? adapt : value | adapt;
  }
  return value;
}

void mh_model_output_state(int word, int *phase, int *kc)
{
  word_state_t *w = at(word);

  for (int sc = 0; sc < MH_NUM_SC; sc++) {
    for (int lane = 0; lane < MH_NUM_LANES; lane++)
      phase[sc * 4 + lane] = mh_wavg_word(&wavg, word)->phase[sc][lane];
    for (int pol = 0; pol < MH_NUM_POL; pol++)
      kc[sc * 2 + pol] = w->out_kc[sc][pol];
  }
}

int mh_model_probe(const char *name, int word, int sc, int pol, int lane)
{
  word_state_t *w;

  if (!strncmp(name, "adapt_", 6))
    return mh_adapt_probe(name, word, sc, pol, lane);
  if (word < 0 || word >= next_word - 1 || word < next_word - RING + 2)
    return 0;
  w = at(word);
  sc &= 7;
  pol &= 1;
  lane &= 3;
  if (!strcmp(name, "y_re")) return w->y_re[sc][pol][lane];
  if (!strcmp(name, "y_im")) return w->y_im[sc][pol][lane];
  if (word > next_word - 1 - FO_BEHIND)
    return 0;
  if (!strcmp(name, "z_re")) return w->z_re[sc][pol][lane];
  if (!strcmp(name, "z_im")) return w->z_im[sc][pol][lane];
  if (!strcmp(name, "nco_phase")) return w->nco_phase[lane];
  if (!strcmp(name, "freq")) return w->freq;
  if (!strcmp(name, "included")) return w->included;
  if (!strcmp(name, "sum_re")) return w->sum_re;
  if (!strcmp(name, "sum_im")) return w->sum_im;
  if (!strcmp(name, "residual")) return w->residual;
  if (!strcmp(name, "loop_f")) return (int)w->loop_f;
  if (!strcmp(name, "loop_r")) return (int)w->loop_r;
  if (!strcmp(name, "smooth")) return (int)w->smooth;
  if (!strcmp(name, "locked")) return w->locked;
  if (!strcmp(name, "gear")) return w->gear;
  if (word <= next_word - 1 - LAG) {
    if (!strcmp(name, "restart")) return w->out_restart[sc];
    if (!strcmp(name, "kc")) return w->out_kc[sc][pol];
    if (!strcmp(name, "sync")) return w->out_sync[sc][pol];
    if (!strcmp(name, "sync_reported")) return w->out_reported[sc][pol];
    if (!strcmp(name, "lane_pilot")) return w->out_lane_pilot[sc];
    if (!strcmp(name, "slip")) return w->out_slip[sc];
    if (!strcmp(name, "slips")) return w->out_slips[sc];
  }
  if (word <= wavg.clock - 1 - 28) {
    mh_wavg_word_t *aw = mh_wavg_word(&wavg, word);
    if (!strcmp(name, "phase")) return aw->phase[sc][lane];
    if (!strcmp(name, "position")) return aw->position;
    if (!strcmp(name, "qualified")) return aw->qualified[sc];
    if (!strcmp(name, "boundary")) return aw->boundary;
    if (!strcmp(name, "failed")) return mh_wavg_status(&wavg, word + 28)->failed[sc];
    if (!strcmp(name, "offset")) return mh_wavg_status(&wavg, word + 28)->offset[sc];
    if (!strcmp(name, "snr")) return mh_wavg_status(&wavg, word + 28)->snr[sc];
    if (!strcmp(name, "state")) return mh_wavg_status(&wavg, word + 28)->state[sc];
    if (!strcmp(name, "settle")) return mh_wavg_status(&wavg, word + 28)->settle[sc];
    if (!strcmp(name, "live")) return mh_wavg_status(&wavg, word + 28)->live[sc];
    if (!strcmp(name, "skew")) return aw->cfg.skew[sc];
    if (!strcmp(name, "enable")) return aw->cfg.enable[sc];
  }
  if (word <= wavg.clock - 1 - 23) {
    mh_wavg_word_t *aw = mh_wavg_word(&wavg, word);
    const mh_wavg_status_t *use = mh_wavg_status(&wavg, word + 23);
    if (!strcmp(name, "v")) return aw->v[sc][lane];
    if (!strcmp(name, "psi")) return aw->psi;
    if (!strcmp(name, "anchor")) return aw->anchor[lane];
    if (!strcmp(name, "anchor_sc")) return aw->anchor_sc[lane];
    if (!strcmp(name, "ref_ready")) return aw->ref_ready[lane];
    if (!strcmp(name, "delta")) return aw->delta[sc][lane];
    if (!strcmp(name, "keep")) return aw->keep[sc][lane];
    if (!strcmp(name, "common_phase")) return aw->phi[lane];
    if (!strcmp(name, "weight")) return use->weight[sc];
    if (!strcmp(name, "weight_raw")) return use->weight_raw[sc];
    if (!strcmp(name, "common_valid")) return use->phase_valid;
    if (!strcmp(name, "reference")) return use->reference;
    if (!strcmp(name, "reference_live")) return use->ref_live;
  }
  if (word > next_word - 1 - FO_BEHIND - 4)
    return 0;
  if (!strcmp(name, "bps_index")) return w->bps_index[sc];
  if (!strcmp(name, "bps_quality")) return w->bps_quality[sc];
  if (!strcmp(name, "u")) return w->u[sc];
  return 0;
}
