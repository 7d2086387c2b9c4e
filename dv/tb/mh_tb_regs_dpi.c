#include <string.h>
#include "../../sw/mh_cpr_regs.h"

/* access kinds, as the testbench register map numbers them */
enum { ACCESS_RW = 1, ACCESS_RO = 2, ACCESS_WO = 3, ACCESS_COMMIT = 4 };

/* placement of a register in the map */
enum { PLACE_GLOBAL = 0, PLACE_SC = 1, PLACE_COEF_PROG = 2, PLACE_COEF_ADAPT = 3 };

typedef struct {
  const char *name;
  unsigned shift;
  unsigned mask;
} field_t;

typedef struct {
  const char *name;
  unsigned offset;
  unsigned reset;
  int access;
  int place;
  const field_t *fields;
  int num_fields;
} reg_t;

#define FIELD(reg, field) {#field, MH_##reg##_##field##_SHIFT, MH_##reg##_##field##_MASK}
#define FIELDS(list) list, (int)(sizeof list / sizeof list[0])

static const field_t id_fields[] = {FIELD(ID, REVISION), FIELD(ID, NUM_SC), FIELD(ID, TAG)};
static const field_t commit_fields[] = {FIELD(COMMIT, REQ), FIELD(COMMIT, LOAD)};
static const field_t status_fields[] = {FIELD(STATUS, FO_LOCK), FIELD(STATUS, COMMIT_PENDING),
                                        FIELD(STATUS, PHASE_VALID), FIELD(STATUS, REFERENCE)};
static const field_t sc_enable_fields[] = {FIELD(SC_ENABLE, ENABLE)};
static const field_t ref_cfg_fields[] = {FIELD(REF_CFG, PREF_REF)};
static const field_t fo_gain_fields[] = {FIELD(FO_GAIN, ACQ_KP), FIELD(FO_GAIN, ACQ_KI), FIELD(FO_GAIN, TRK_KP),
                                         FIELD(FO_GAIN, TRK_KI)};
static const field_t fo_lock_cfg_fields[] = {FIELD(FO_LOCK_CFG, LOCK_BAND), FIELD(FO_LOCK_CFG, LOCK_COUNT)};
static const field_t fo_freq_fields[] = {FIELD(FO_FREQ, FREQ)};
static const field_t wavg_cfg_fields[] = {FIELD(WAVG_CFG, OUTLIER_PHASE), FIELD(WAVG_CFG, MIN_VALID),
                                          FIELD(WAVG_CFG, TRACK_SHIFT)};
static const field_t outlier_qual_fields[] = {FIELD(OUTLIER_QUAL, OUTLIER_QUALITY)};
static const field_t fail_cfg_fields[] = {FIELD(FAIL_CFG, VAR_THRESHOLD), FIELD(FAIL_CFG, FAIL_COUNT),
                                          FIELD(FAIL_CFG, RESTORE_COUNT)};
static const field_t pilot_cfg_fields[] = {FIELD(PILOT_CFG, SYNC_COUNT), FIELD(PILOT_CFG, LOSS_COUNT)};
static const field_t adapt_step_fields[] = {FIELD(ADAPT_STEP, MU_CMA), FIELD(ADAPT_STEP, MU_DD),
                                            FIELD(ADAPT_STEP, LEAK_SHIFT)};
static const field_t cma_radius_fields[] = {FIELD(CMA_RADIUS, CMA_RADIUS)};
static const field_t cma_switch_fields[] = {FIELD(CMA_SWITCH, CMA_THRESHOLD), FIELD(CMA_SWITCH, CMA_INTERVALS)};
static const field_t degen_cfg_fields[] = {FIELD(DEGEN_CFG, DEGEN_THRESHOLD)};
static const field_t count_clear_fields[] = {FIELD(COUNT_CLEAR, SLIPS), FIELD(COUNT_CLEAR, RESEEDS)};
static const field_t sc_cfg_fields[] = {FIELD(SC_CFG, SKEW), FIELD(SC_CFG, SOFT_SCALE), FIELD(SC_CFG, ADAPT_MODE)};
static const field_t sc_state_fields[] = {FIELD(SC_STATE, MODE),    FIELD(SC_STATE, ACQUIRING), FIELD(SC_STATE, TRACKING),
                                          FIELD(SC_STATE, FAILED),  FIELD(SC_STATE, ENABLED),   FIELD(SC_STATE, SYNC_X),
                                          FIELD(SC_STATE, SYNC_Y),  FIELD(SC_STATE, REFERENCE)};
static const field_t sc_snr_fields[] = {FIELD(SC_SNR, SNR)};
static const field_t sc_weight_fields[] = {FIELD(SC_WEIGHT, WEIGHT)};
static const field_t sc_slips_fields[] = {FIELD(SC_SLIPS, SLIPS)};
static const field_t sc_reseeds_fields[] = {FIELD(SC_RESEEDS, RESEEDS)};
static const field_t sc_offset_fields[] = {FIELD(SC_OFFSET, OFFSET)};
static const field_t coef_fields[] = {FIELD(COEF, RE), FIELD(COEF, IM)};

/* the access kinds come from the register map of the interface document, the rest from the header */
static const reg_t regs[] = {
    {"ID", MH_ID_OFFSET, MH_ID_RESET, ACCESS_RO, PLACE_GLOBAL, FIELDS(id_fields)},
    {"COMMIT", MH_COMMIT_OFFSET, MH_COMMIT_RESET, ACCESS_COMMIT, PLACE_GLOBAL, FIELDS(commit_fields)},
    {"STATUS", MH_STATUS_OFFSET, MH_STATUS_RESET, ACCESS_RO, PLACE_GLOBAL, FIELDS(status_fields)},
    {"SC_ENABLE", MH_SC_ENABLE_OFFSET, MH_SC_ENABLE_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(sc_enable_fields)},
    {"REF_CFG", MH_REF_CFG_OFFSET, MH_REF_CFG_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(ref_cfg_fields)},
    {"FO_GAIN", MH_FO_GAIN_OFFSET, MH_FO_GAIN_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(fo_gain_fields)},
    {"FO_LOCK_CFG", MH_FO_LOCK_CFG_OFFSET, MH_FO_LOCK_CFG_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(fo_lock_cfg_fields)},
    {"FO_FREQ", MH_FO_FREQ_OFFSET, MH_FO_FREQ_RESET, ACCESS_RO, PLACE_GLOBAL, FIELDS(fo_freq_fields)},
    {"WAVG_CFG", MH_WAVG_CFG_OFFSET, MH_WAVG_CFG_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(wavg_cfg_fields)},
    {"OUTLIER_QUAL", MH_OUTLIER_QUAL_OFFSET, MH_OUTLIER_QUAL_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(outlier_qual_fields)},
    {"FAIL_CFG", MH_FAIL_CFG_OFFSET, MH_FAIL_CFG_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(fail_cfg_fields)},
    {"PILOT_CFG", MH_PILOT_CFG_OFFSET, MH_PILOT_CFG_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(pilot_cfg_fields)},
    {"ADAPT_STEP", MH_ADAPT_STEP_OFFSET, MH_ADAPT_STEP_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(adapt_step_fields)},
    {"CMA_RADIUS", MH_CMA_RADIUS_OFFSET, MH_CMA_RADIUS_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(cma_radius_fields)},
    {"CMA_SWITCH", MH_CMA_SWITCH_OFFSET, MH_CMA_SWITCH_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(cma_switch_fields)},
    {"DEGEN_CFG", MH_DEGEN_CFG_OFFSET, MH_DEGEN_CFG_RESET, ACCESS_RW, PLACE_GLOBAL, FIELDS(degen_cfg_fields)},
    {"COUNT_CLEAR", MH_COUNT_CLEAR_OFFSET, MH_COUNT_CLEAR_RESET, ACCESS_WO, PLACE_GLOBAL, FIELDS(count_clear_fields)},
    {"SC_CFG", MH_SC_CFG_OFFSET, MH_SC_CFG_RESET, ACCESS_RW, PLACE_SC, FIELDS(sc_cfg_fields)},
    {"SC_STATE", MH_SC_STATE_OFFSET, MH_SC_STATE_RESET, ACCESS_RO, PLACE_SC, FIELDS(sc_state_fields)},
    {"SC_SNR", MH_SC_SNR_OFFSET, MH_SC_SNR_RESET, ACCESS_RO, PLACE_SC, FIELDS(sc_snr_fields)},
    {"SC_WEIGHT", MH_SC_WEIGHT_OFFSET, MH_SC_WEIGHT_RESET, ACCESS_RO, PLACE_SC, FIELDS(sc_weight_fields)},
    {"SC_SLIPS", MH_SC_SLIPS_OFFSET, MH_SC_SLIPS_RESET, ACCESS_RO, PLACE_SC, FIELDS(sc_slips_fields)},
    {"SC_RESEEDS", MH_SC_RESEEDS_OFFSET, MH_SC_RESEEDS_RESET, ACCESS_RO, PLACE_SC, FIELDS(sc_reseeds_fields)},
    {"SC_OFFSET", MH_SC_OFFSET_OFFSET, MH_SC_OFFSET_RESET, ACCESS_RO, PLACE_SC, FIELDS(sc_offset_fields)},
    {"COEF_PROG", 0u, 0u, ACCESS_RW, PLACE_COEF_PROG, FIELDS(coef_fields)},
    {"COEF_ADAPT", 0u, 0u, ACCESS_RO, PLACE_COEF_ADAPT, FIELDS(coef_fields)},
};

#define NUM_REGS ((int)(sizeof regs / sizeof regs[0]))

static const reg_t *reg_at(int index) { return index >= 0 && index < NUM_REGS ? &regs[index] : 0; }

int mh_hdr_reg_count(void) { return NUM_REGS; }

const char *mh_hdr_reg_name(int index) { return reg_at(index) ? reg_at(index)->name : ""; }

int mh_hdr_reg_access(int index) { return reg_at(index) ? reg_at(index)->access : 0; }

int mh_hdr_reg_place(int index) { return reg_at(index) ? reg_at(index)->place : -1; }

/* byte address of one instance: sc selects the subcarrier, row and tap the coefficient */
int mh_hdr_reg_addr(int index, int sc, int row, int tap)
{
  const reg_t *r = reg_at(index);

  if (!r)
    return -1;
  switch (r->place) {
  case PLACE_SC: return (int)MH_SC_ADDR(sc, r->offset);
  case PLACE_COEF_PROG: return (int)MH_COEF_PROG_ADDR(sc, row, tap);
  case PLACE_COEF_ADAPT: return (int)MH_COEF_ADAPT_ADDR(sc, row, tap);
  default: return (int)r->offset;
  }
}

/* reset value of one instance in a block built with num_sc subcarriers */
int mh_hdr_reg_reset(int index, int num_sc, int row, int tap)
{
  const reg_t *r = reg_at(index);

  if (!r)
    return 0;
  if (r->place == PLACE_COEF_PROG || r->place == PLACE_COEF_ADAPT)
    return (int)MH_COEF_RESET(row, tap);
  if (r->offset == MH_ID_OFFSET && r->place == PLACE_GLOBAL)
    return (int)MH_ID_VALUE(num_sc);
  if (r->offset == MH_SC_ENABLE_OFFSET && r->place == PLACE_GLOBAL)
    return (int)MH_SC_ENABLE_VALUE(num_sc);
  return (int)r->reset;
}

int mh_hdr_field_count(int index) { return reg_at(index) ? reg_at(index)->num_fields : 0; }

static const field_t *field_at(int index, int field)
{
  const reg_t *r = reg_at(index);
  return r && field >= 0 && field < r->num_fields ? &r->fields[field] : 0;
}

const char *mh_hdr_field_name(int index, int field) { return field_at(index, field) ? field_at(index, field)->name : ""; }

int mh_hdr_field_shift(int index, int field) { return field_at(index, field) ? (int)field_at(index, field)->shift : 0; }

int mh_hdr_field_mask(int index, int field) { return field_at(index, field) ? (int)field_at(index, field)->mask : 0; }

/* geometry and constants */
int mh_hdr_const(const char *name)
{
  static const struct {
    const char *name;
    unsigned value;
  } table[] = {
      {"NUM_SC_MAX", MH_NUM_SC_MAX},
      {"NUM_ROWS", MH_NUM_ROWS},
      {"NUM_TAPS", MH_NUM_TAPS},
      {"ROW_XX", MH_ROW_XX},
      {"ROW_XY", MH_ROW_XY},
      {"ROW_YX", MH_ROW_YX},
      {"ROW_YY", MH_ROW_YY},
      {"CENTER_TAP", MH_CENTER_TAP},
      {"SUPERFRAME_CLOCKS", MH_SUPERFRAME_CLOCKS},
      {"ID_TAG", MH_ID_TAG},
      {"ID_REVISION", MH_ID_REVISION},
      {"SC_BASE", MH_SC_BASE},
      {"SC_STRIDE", MH_SC_STRIDE},
      {"COEF_PROG_BASE", MH_COEF_PROG_BASE},
      {"COEF_ADAPT_BASE", MH_COEF_ADAPT_BASE},
      {"COEF_SC_STRIDE", MH_COEF_SC_STRIDE},
      {"COEF_ROW_STRIDE", MH_COEF_ROW_STRIDE},
      {"COEF_TAP_STRIDE", MH_COEF_TAP_STRIDE},
      {"COEF_ONE", MH_COEF_ONE},
      {"ADAPT_MODE_FROZEN", MH_SC_CFG_ADAPT_MODE_FROZEN},
      {"ADAPT_MODE_CMA", MH_SC_CFG_ADAPT_MODE_CMA},
      {"ADAPT_MODE_DD", MH_SC_CFG_ADAPT_MODE_DD},
      {"ADAPT_MODE_AUTO", MH_SC_CFG_ADAPT_MODE_AUTO},
      {"MAP_END", MH_MAP_END},
  };

  for (unsigned k = 0; k < sizeof table / sizeof table[0]; k++)
    if (!strcmp(table[k].name, name))
      return (int)table[k].value;
  return -1;
}

/* address helpers of the header, for the register driver */
int mh_hdr_sc_addr(int sc, int offset) { return (int)MH_SC_ADDR(sc, offset); }
int mh_hdr_sc_cfg_addr(int sc) { return (int)MH_SC_CFG_ADDR(sc); }
int mh_hdr_sc_state_addr(int sc) { return (int)MH_SC_STATE_ADDR(sc); }
int mh_hdr_sc_snr_addr(int sc) { return (int)MH_SC_SNR_ADDR(sc); }
int mh_hdr_sc_weight_addr(int sc) { return (int)MH_SC_WEIGHT_ADDR(sc); }
int mh_hdr_sc_slips_addr(int sc) { return (int)MH_SC_SLIPS_ADDR(sc); }
int mh_hdr_sc_reseeds_addr(int sc) { return (int)MH_SC_RESEEDS_ADDR(sc); }
int mh_hdr_sc_offset_addr(int sc) { return (int)MH_SC_OFFSET_ADDR(sc); }
int mh_hdr_coef_prog_addr(int sc, int row, int tap) { return (int)MH_COEF_PROG_ADDR(sc, row, tap); }
int mh_hdr_coef_adapt_addr(int sc, int row, int tap) { return (int)MH_COEF_ADAPT_ADDR(sc, row, tap); }
int mh_hdr_coef_index(int sc, int row, int tap) { return (int)MH_COEF_INDEX(sc, row, tap); }
int mh_hdr_coef_reset(int row, int tap) { return (int)MH_COEF_RESET(row, tap); }

int mh_hdr_coef_word(int re, int im)
{
  return (int)((((unsigned)re << MH_COEF_RE_SHIFT) & MH_COEF_RE_MASK) |
               (((unsigned)im << MH_COEF_IM_SHIFT) & MH_COEF_IM_MASK));
}

int mh_hdr_sc_cfg_word(int skew, int soft_scale, int mode)
{
  return (int)((((unsigned)skew << MH_SC_CFG_SKEW_SHIFT) & MH_SC_CFG_SKEW_MASK) |
               (((unsigned)soft_scale << MH_SC_CFG_SOFT_SCALE_SHIFT) & MH_SC_CFG_SOFT_SCALE_MASK) |
               (((unsigned)mode << MH_SC_CFG_ADAPT_MODE_SHIFT) & MH_SC_CFG_ADAPT_MODE_MASK));
}
