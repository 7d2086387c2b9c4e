#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"

/* unit view of the adaptation model for the mh_eq_adapt testbench */
void mh_unit_adapt_reset(int num_sc)
{
  mh_regs_init(num_sc);
  mh_adapt_reset();
}

void mh_unit_adapt_word(int word, int sc, int valid, const int *x_re, const int *x_im, const int *y_re,
                        const int *y_im, const int *z_re, const int *z_im, int nco_phase, int locked)
{
  mh_adapt_in_t in;

  memset(&in, 0, sizeof in);
  in.valid = valid;
  for (int pol = 0; pol < MH_NUM_POL; pol++) {
    for (int k = 0; k < MH_SAMPLES; k++) {
      in.x_re[pol][k] = valid ? x_re[pol * MH_SAMPLES + k] : 0;
      in.x_im[pol][k] = valid ? x_im[pol * MH_SAMPLES + k] : 0;
    }
    for (int lane = 0; lane < MH_NUM_LANES; lane++) {
      in.z_re[pol][lane] = z_re[pol * MH_NUM_LANES + lane];
      in.z_im[pol][lane] = z_im[pol * MH_NUM_LANES + lane];
    }
    in.y_re[pol] = y_re[pol];
    in.y_im[pol] = y_im[pol];
  }
  in.nco_phase = nco_phase;
  mh_adapt_word(word, sc, &in, locked);
}

void mh_unit_adapt_block(int block, int sc, int index) { mh_adapt_block(block, sc, index); }

void mh_unit_adapt_failed(int clock, int sc, int failed) { mh_adapt_failed(clock, sc, failed); }

/* the clock after word, with that word's configuration and load bit */
void mh_unit_adapt_clock(int word, int sc, int load, const int *settings, const int *coef_re, const int *coef_im)
{
  mh_cfg_t cfg;
  int h_re[MH_NUM_COEF], h_im[MH_NUM_COEF];

  memset(&cfg, 0, sizeof cfg);
  cfg.adapt_mode[sc] = settings[0];
  cfg.mu_cma = settings[1];
  cfg.mu_dd = settings[2];
  cfg.leak_shift = settings[3];
  cfg.cma_radius = settings[4];
  cfg.cma_threshold = settings[5];
  cfg.cma_intervals = settings[6];
  cfg.degen_threshold = settings[7];
  memcpy(cfg.coef_re[sc], coef_re, sizeof cfg.coef_re[sc]);
  memcpy(cfg.coef_im[sc], coef_im, sizeof cfg.coef_im[sc]);
  mh_adapt_taps(word, sc, load, &cfg, h_re, h_im);
}
