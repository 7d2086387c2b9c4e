#ifndef MH_ADAPT_H
#define MH_ADAPT_H

#include "mh_model_int.h"

#ifdef __cplusplus
extern "C" {
#endif

/* one word of one subcarrier as mh_eq_adapt sees it: y of lane 0, z of every lane */
typedef struct {
  int valid;
  int x_re[MH_NUM_POL][MH_SAMPLES];
  int x_im[MH_NUM_POL][MH_SAMPLES];
  int y_re[MH_NUM_POL], y_im[MH_NUM_POL];
  int z_re[MH_NUM_POL][MH_NUM_LANES], z_im[MH_NUM_POL][MH_NUM_LANES];
  int nco_phase;
} mh_adapt_in_t;

/* fixed point, called by the chain in word order */
void mh_adapt_reset(void);
void mh_adapt_taps(int word, int sc, int load, const mh_cfg_t *cfg, int *h_re, int *h_im);
void mh_adapt_word(int word, int sc, const mh_adapt_in_t *in, int locked);
void mh_adapt_block(int block, int sc, int index);
void mh_adapt_failed(int clock, int sc, int failed);
void mh_adapt_count_clear(int clock, int mask);

/* mh_adapt_if in an absolute clock, -1 for a clock not yet processed */
int mh_adapt_acquiring(int clock, int sc);
int mh_adapt_restore(int clock, int sc);

/* expected register read completing in the given clock, -1 where nothing is predicted */
int mh_adapt_read(int addr, int clock);

/* "adapt_coef_re", "adapt_coef_im", "adapt_state_re", "adapt_state_im" of one tap, "adapt_mode" and
   "adapt_reseeds", as the equalizer uses them for word */
int mh_adapt_probe(const char *name, int word, int sc, int row, int tap);

int mh_adapt_loop_delay(void);

/* sum of the 12-bit coefficients of each row that mh_eq uses for word, rows XX, XY, YX, YY */
void mh_adapt_row_sums(int word, int sc, int *sum_re, int *sum_im);

/* double precision: y of lane 0 in input units, z of every lane in 16QAM level units, NCO phase of lane 0 in turns */
#ifndef __cplusplus
typedef struct {
  int valid;
  double _Complex x[MH_NUM_POL][MH_SAMPLES];
  double _Complex y[MH_NUM_POL];
  double _Complex z[MH_NUM_POL][MH_NUM_LANES];
  double nco_phase;
} mh_dadapt_in_t;

void mh_dadapt_reset(const mh_cfg_t *cfg);
void mh_dadapt_word(int word, int sc, const mh_dadapt_in_t *in);
void mh_dadapt_block(int block, int sc, double theta);
void mh_dadapt_locked(int word, int locked);
void mh_dadapt_clock(int t, int sc, int failed);
void mh_dadapt_taps(int sc, double _Complex *h);
int mh_dadapt_acquiring(int clock, int sc);
int mh_dadapt_restore(int clock, int sc);
int mh_dadapt_reseeds(int sc);
#endif

#ifdef __cplusplus
}
#endif

#endif
