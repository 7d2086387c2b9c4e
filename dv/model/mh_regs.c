#include <string.h>
#include "mh_model.h"
#include "mh_model_int.h"

#define REG_WORDS 1024

static uint32_t shadow[REG_WORDS];
static int regs_num_sc = MH_NUM_SC;

static int coef_offset(int addr, int *sc, int *row, int *tap)
{
  int rel = addr - 0x400;
  if (rel < 0 || rel >= 0x400)
    return 0;
  *sc = rel / 0x80;
  *row = (rel % 0x80) / 0x20;
  *tap = (rel % 0x20) / 4;
  return *tap < MH_NUM_TAPS && *sc < regs_num_sc;
}

/* write mask of a shadow register, 0 for read-only, write-only or unmapped */
static uint32_t write_mask(int addr)
{
  int sc, row, tap;

  if (addr & 3)
    return 0;
  switch (addr) {
  case 0x004: return 0xFF01;
  case 0x00C: return 0xFF;
  case 0x010: return 0x7;
  case 0x014: return 0xFFFF;
  case 0x018: return 0xFFFFFFFF;
  case 0x020: return 0xF1FFF;
  case 0x024: return 0x1FFFF;
  case 0x028: return 0xFFFFFF;
  case 0x02C: return 0xFF;
  case 0x030: return 0xFFF;
  case 0x034: return 0xFFFF;
  case 0x038: return 0xFFFFFF;
  case 0x03C: return 0xFFF;
  default: break;
  }
  if (addr >= 0x100 && addr < 0x100 + 0x20 * regs_num_sc && (addr & 0x1F) == 0)
    return 0x3FF3F;
  if (coef_offset(addr, &sc, &row, &tap))
    return 0x0FFF0FFF;
  return 0;
}

void mh_model_shadow_reset(void)
{
  memset(shadow, 0, sizeof shadow);
  shadow[0x00C >> 2] = 0xFF;
  shadow[0x014 >> 2] = 0xFDF7;
  shadow[0x018 >> 2] = 0x1000800;
  shadow[0x020 >> 2] = 0x20840;
  shadow[0x024 >> 2] = 0x1FFFF;
  shadow[0x028 >> 2] = 0x332F00;
  shadow[0x02C >> 2] = 0x43;
  shadow[0x030 >> 2] = 0xE87;
  shadow[0x034 >> 2] = 0x34D;
  shadow[0x038 >> 2] = 0x801A0;
  shadow[0x03C >> 2] = 0x400;
  for (int sc = 0; sc < regs_num_sc; sc++) {
    shadow[(0x100 + 0x20 * sc) >> 2] = 0x2000;
    shadow[(0x400 + 0x80 * sc + 0x20 * 0 + 4 * 3) >> 2] = 0x400;
    shadow[(0x400 + 0x80 * sc + 0x20 * 3 + 4 * 3) >> 2] = 0x400;
  }
}

void mh_regs_init(int num_sc)
{
  regs_num_sc = num_sc < 1 ? 1 : (num_sc > MH_NUM_SC ? MH_NUM_SC : num_sc);
  mh_model_shadow_reset();
}

int mh_regs_num_sc(void) { return regs_num_sc; }

void mh_model_shadow_write(int addr, int data, int strb)
{
  uint32_t mask = write_mask(addr);
  uint32_t bytes = 0;

  for (int i = 0; i < 4; i++)
    if (strb & (1 << i))
      bytes |= 0xFFu << (8 * i);
  if (addr == 0x040) {
    mh_chain_count_clear((int)((uint32_t)data & bytes) & 0xFF);
    mh_adapt_count_clear(mh_model_word(), (int)(((uint32_t)data & bytes) >> 8) & 0xFF);
  }
  mask &= bytes;
  if (!mask)
    return;
  shadow[addr >> 2] = (shadow[addr >> 2] & ~mask) | ((uint32_t)data & mask);
}

int mh_model_shadow_read(int addr)
{
  if (addr < 0 || addr >= 4 * REG_WORDS || (addr & 3))
    return 0;
  return (int)shadow[addr >> 2];
}

void mh_regs_decode(mh_cfg_t *cfg)
{
  uint32_t gain = shadow[0x014 >> 2];
  uint32_t lock = shadow[0x018 >> 2];

  memset(cfg, 0, sizeof *cfg);
  cfg->acq_kp = gain & 0xF;
  cfg->acq_ki = (gain >> 4) & 0xF;
  cfg->trk_kp = (gain >> 8) & 0xF;
  cfg->trk_ki = (gain >> 12) & 0xF;
  cfg->lock_band = lock & 0xFFFF;
  cfg->lock_count = (lock >> 16) & 0xFFFF;
  cfg->mu_cma = shadow[0x030 >> 2] & 0xF;
  cfg->mu_dd = (shadow[0x030 >> 2] >> 4) & 0xF;
  cfg->leak_shift = (shadow[0x030 >> 2] >> 8) & 0xF;
  cfg->cma_radius = shadow[0x034 >> 2] & 0xFFFF;
  cfg->cma_threshold = shadow[0x038 >> 2] & 0xFFFF;
  cfg->cma_intervals = (shadow[0x038 >> 2] >> 16) & 0xFF;
  cfg->degen_threshold = shadow[0x03C >> 2] & 0xFFF;
  cfg->pref_ref = shadow[0x010 >> 2] & 0x7;
  cfg->outlier_phase = shadow[0x020 >> 2] & 0xFF;
  cfg->min_valid = (shadow[0x020 >> 2] >> 8) & 0x1F;
  cfg->track_shift = (shadow[0x020 >> 2] >> 16) & 0xF;
  cfg->outlier_quality = shadow[0x024 >> 2] & 0x1FFFF;
  cfg->var_threshold = shadow[0x028 >> 2] & 0xFFFF;
  cfg->fail_count = (shadow[0x028 >> 2] >> 16) & 0xF;
  cfg->restore_count = (shadow[0x028 >> 2] >> 20) & 0xF;
  cfg->sync_count = shadow[0x02C >> 2] & 0xF;
  cfg->loss_count = (shadow[0x02C >> 2] >> 4) & 0xF;
  for (int sc = 0; sc < regs_num_sc; sc++) {
    uint32_t sc_cfg = shadow[(0x100 + 0x20 * sc) >> 2];
    cfg->enable[sc] = (shadow[0x00C >> 2] >> sc) & 1;
    cfg->skew[sc] = sc_cfg & 0x3F;
    cfg->soft_scale[sc] = (sc_cfg >> 8) & 0xFF;
    cfg->adapt_mode[sc] = (sc_cfg >> 16) & 0x3;
    for (int row = 0; row < MH_NUM_ROWS; row++)
      for (int tap = 0; tap < MH_NUM_TAPS; tap++) {
        uint32_t word = shadow[(0x400 + 0x80 * sc + 0x20 * row + 4 * tap) >> 2];
        cfg->coef_re[sc][row * MH_NUM_TAPS + tap] = mh_sext(word & 0xFFF, 12);
        cfg->coef_im[sc][row * MH_NUM_TAPS + tap] = mh_sext((word >> 16) & 0xFFF, 12);
      }
  }
}
