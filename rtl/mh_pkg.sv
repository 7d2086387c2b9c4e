package mh_pkg;

  // constants of the register map and of units built later are shared with the model
  /* verilator lint_off UNUSEDPARAM */

  // stream geometry
  localparam int NUM_SC_MAX = 8;
  localparam int NUM_POL = 2;
  localparam int NUM_LANES = 4;
  localparam int SAMPLES_PER_WORD = 2 * NUM_LANES;
  localparam int POL_X = 0;
  localparam int POL_Y = 1;

  // input samples and equalizer
  localparam int SAMPLE_W = 10;
  localparam int NUM_TAPS = 7;
  localparam int CENTER_TAP = 3;
  localparam int COEF_W = 12;
  localparam int COEF_FRAC = 10;
  localparam int COEF_ONE = 1 << COEF_FRAC;
  localparam int NUM_ROWS = 4;
  localparam int ROW_XX = 0;
  localparam int ROW_XY = 1;
  localparam int ROW_YX = 2;
  localparam int ROW_YY = 3;
  localparam int EQ_PROD_W = SAMPLE_W + COEF_W;
  localparam int EQ_ACC_W = EQ_PROD_W + 5;

  // symbols after the equalizer and the frequency loop
  localparam int SYM_W = 12;
  localparam int ROT_W = SYM_W + 1;

  // phase words and phasors
  localparam int PHASE_W = 12;
  localparam int QUARTER_TURN = 1 << (PHASE_W - 2);
  localparam int PHASOR_W = 12;
  localparam int PHASOR_FRAC = 10;
  localparam int PHASOR_AMP = 1023;
  localparam int PHASOR_ROM_DEPTH = QUARTER_TURN;
  localparam int PHASOR_ROM_W = 10;

  // 16QAM grid
  localparam int QAM_UNIT = 64;
  localparam int QAM_THRESHOLD = 2 * QAM_UNIT;
  localparam int QAM_CORNER = 3 * QAM_UNIT;
  localparam int HARD_W = 4;

  // frequency loop
  localparam int NCO_W = 24;
  localparam int FREQ_W = 24;
  localparam int LOOP_F_W = 32;
  localparam int LOOP_R_W = 32;
  localparam int FD_SYM_W = 8;
  localparam int FD_SYM_SHIFT = 1;
  localparam int FD_DIFF_SHIFT = 6;
  localparam int FD_SQ_SHIFT = 9;
  localparam int FD_QUAD_SHIFT = 5;
  localparam int FD_TERM_W = 14;
  localparam int FD_SUM_W = 20;
  localparam int CORDIC_ITER = 8;
  localparam int ANGLE_W = 17;
  localparam int LOCK_SMOOTH_SHIFT = 6;
  localparam int GAIN_W = 4;
  localparam int LOCK_BAND_W = 16;
  localparam int LOCK_COUNT_W = 16;
  localparam int GEAR_COUNT_W = 16;

  // blind phase search
  localparam int NUM_TEST_PHASES = 16;
  localparam int TEST_PHASE_STEP = 64;
  localparam int INDEX_W = 4;
  localparam int BPS_ERR_MAX = 127;
  localparam int BPS_DIST_SHIFT = 4;
  localparam int BPS_DIST_W = 12;
  localparam int BPS_WINDOW_BLOCKS = 8;
  localparam int QUAL_W = 17;

  // alignment, averaging and slicing
  localparam int SKEW_W = 6;
  localparam int MAX_SKEW_WORDS = 16;
  localparam int SCALE_W = 8;
  localparam int SOFT_W = 8;
  localparam int SOFT_SHIFT = 7;
  localparam int SOFT_MAX = 127;
  localparam int WEIGHT_W = 17;
  localparam int WEIGHT_FRAC = 16;
  localparam int SNR_W = 16;
  localparam int COUNT_W = 16;
  localparam int MODE_W = 2;
  localparam int PILOT_PERIOD_WORDS = 16;
  localparam int LFSR_W = 15;
  localparam int QUADRANT_W = 2;
  localparam int NUM_HYPOTHESES = 4;
  localparam int PILOT_FILL = 8;
  localparam int PILOT_FILL_W = 4;
  localparam int PILOT_COUNT_W = 4;
  localparam int TAG_W = 4;

  // weighted average and per-interval work
  localparam int DEV_W = PHASE_W - 2;
  localparam int TRACK_DEV_W = PHASE_W;
  localparam int RAMP_FRAC = 4;
  localparam int RAMP_STEPS = 1 << RAMP_FRAC;
  localparam int WEIGHT_USE_W = WEIGHT_W + RAMP_FRAC;
  localparam int WEIGHT_USE_ONE = 1 << (WEIGHT_FRAC + RAMP_FRAC);
  localparam int AVG_PRODUCT_W = WEIGHT_USE_W + DEV_W;
  localparam int PSI_LAG_WORDS = 6;
  localparam int WINDOW_WORDS = PILOT_PERIOD_WORDS;
  localparam int BLOCK_COUNT_W = $clog2(WINDOW_WORDS + 1);
  localparam int QUAL_SUM_W = QUAL_W + $clog2(WINDOW_WORDS);
  localparam int DEV_SUM_W = TRACK_DEV_W + $clog2(WINDOW_WORDS);
  localparam int COUNT_RECIP_W = 17;
  localparam int COUNT_RECIP_SHIFT = 16;
  localparam int VAR_W = 17;
  localparam int VAR_FLOOR = 16;
  localparam int VAR_MAX = (1 << VAR_W) - 1;
  localparam int HEALTH_COUNT_W = 4;
  localparam int RESTORE_WAIT = 31;
  localparam int RESTORE_WAIT_W = $clog2(RESTORE_WAIT + (1 << SKEW_W) / 4 + 1);
  localparam int NOISY_LATE_CLOCKS = 8;
  localparam int RECIP_IN_W = 32;
  localparam int RECIP_ZEROS_W = $clog2(RECIP_IN_W) + 1;
  localparam int RECIP_MANT_W = 17;
  localparam int RECIP_SEED_INDEX_W = 5;
  localparam int RECIP_SEED_W = 16;
  localparam int RECIP_W = 17;
  localparam int RECIP_LAT = 5;
  localparam int RAW_WEIGHT_W = 29;
  localparam int SNR_SHIFT = 8;
  localparam int WEIGHT_SLOTS = NUM_SC_MAX;
  localparam int REF_W = $clog2(NUM_SC_MAX);

  // adaptation
  localparam int ADAPT_EXTRA_FRAC = 8;
  localparam int ADAPT_STATE_W = COEF_W + ADAPT_EXTRA_FRAC;
  localparam int ADAPT_ERR_W = 13;
  localparam int ADAPT_PROD_W = ADAPT_ERR_W + SAMPLE_W;
  localparam int ADAPT_WINDOW = NUM_TAPS;
  localparam int ADAPT_DELAY_DEPTH = 32;
  localparam int ADAPT_INTERVAL = 16;
  localparam int ADAPT_COUNT_W = 8;
  localparam int ADAPT_ALIGN_CLOCKS = 32;
  localparam int ADAPT_WORD_SUM_W = 14;
  localparam int ADAPT_CROSS_SUM_W = 33;
  localparam int ADAPT_CROSS_W = 20;
  localparam int ADAPT_RESEED_WAIT = 2;
  localparam int ADAPT_ALIGN_SKIP = 2;
  localparam int ADAPT_DISP_W = 29;
  localparam int ADAPT_DISP_SHIFT = 11;
  localparam int ADAPT_CMA_SHIFT = 8;
  localparam int ADAPT_CMA_ROUND = 6;
  localparam int ADAPT_ANGLE_ROUND = 6;
  localparam int DEGEN_SUM_SHIFT = 6;
  localparam int DEGEN_PIPE = 7;
  localparam int ADAPT_LOOP_DELAY = 24;

  // adaptation modes
  localparam logic [MODE_W-1:0] MODE_FROZEN = 2'd0;
  localparam logic [MODE_W-1:0] MODE_CMA = 2'd1;
  localparam logic [MODE_W-1:0] MODE_DD = 2'd2;
  localparam logic [MODE_W-1:0] MODE_AUTO = 2'd3;

  // pipeline schedule in clocks
  localparam int LAT_EQ = 6;
  localparam int LAT_FO = 2;
  localparam int LAT_BPS = 11;
  localparam int LAT_ALIGN_PHASE = 3;
  localparam int LAT_WAVG = 7;
  localparam int LAT_SLICE = 6;
  localparam int LAT_TOTAL = 40;
  localparam int LAT_ALIGN_DATA = LAT_BPS + LAT_ALIGN_PHASE + LAT_WAVG;
  localparam int LAT_BALANCE = LAT_TOTAL - LAT_EQ - LAT_FO - LAT_ALIGN_DATA - LAT_SLICE;
  localparam int FO_LOOP_DELAY = 14;
  localparam int SUPERFRAME_CLOCKS = 256;

  // register port
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [PHASE_W-1:0] phase_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } sample_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] re;
    logic signed [COEF_W-1:0] im;
  } coef_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] re;
    logic signed [SYM_W-1:0] im;
  } sym_t;

  typedef struct packed {
    logic signed [PHASOR_W-1:0] re;
    logic signed [PHASOR_W-1:0] im;
  } phasor_t;

  typedef sample_t [SAMPLES_PER_WORD-1:0] sample_word_t;
  typedef sample_word_t [NUM_POL-1:0] sample_pair_t;
  typedef sym_t [NUM_LANES-1:0] sym_word_t;
  typedef sym_word_t [NUM_POL-1:0] sym_pair_t;
  typedef coef_t [NUM_TAPS-1:0] coef_row_t;
  typedef coef_row_t [NUM_ROWS-1:0] coef_set_t;

  // coefficient c + jd with its sums c + d and d - c for the three-multiply product
  typedef struct packed {
    logic signed [COEF_W:0] sum;
    logic signed [COEF_W:0] diff;
  } coef_pair_t;

  // adaptation state of one tap, 8 fraction bits below the coefficient
  typedef struct packed {
    logic signed [ADAPT_STATE_W-1:0] re;
    logic signed [ADAPT_STATE_W-1:0] im;
  } tap_state_t;

  typedef tap_state_t [NUM_TAPS-1:0] tap_state_row_t;

  // interval sum of the word-by-word fourth-power cross products
  typedef struct packed {
    logic signed [ADAPT_CROSS_SUM_W-1:0] re;
    logic signed [ADAPT_CROSS_SUM_W-1:0] im;
  } cross_sum_t;
  typedef tap_state_row_t [NUM_ROWS-1:0] tap_state_set_t;
  typedef tap_state_row_t [NUM_POL-1:0] tap_state_pair_t;

  typedef coef_pair_t [NUM_TAPS-1:0] coef_pair_row_t;
  typedef coef_pair_row_t [NUM_ROWS-1:0] coef_pair_set_t;
  typedef phase_t [NUM_LANES-1:0] lane_phase_t;

  // active configuration of one subcarrier
  typedef struct packed {
    logic enable;
    logic [SKEW_W-1:0] skew;
    logic [SCALE_W-1:0] soft_scale;
    logic [MODE_W-1:0] adapt_mode;
  } sc_cfg_t;

  // active configuration of the frequency loop
  typedef struct packed {
    logic [GAIN_W-1:0] acq_kp;
    logic [GAIN_W-1:0] acq_ki;
    logic [GAIN_W-1:0] trk_kp;
    logic [GAIN_W-1:0] trk_ki;
    logic [LOCK_BAND_W-1:0] lock_band;
    logic [LOCK_COUNT_W-1:0] lock_count;
  } fo_cfg_t;

  // active configuration of alignment, averaging and pilots
  typedef struct packed {
    logic [2:0] pref_ref;
    logic [7:0] outlier_phase;
    logic [QUAL_W-1:0] outlier_quality;
    logic [4:0] min_valid;
    logic [3:0] track_shift;
    logic [15:0] var_threshold;
    logic [3:0] fail_count;
    logic [3:0] restore_count;
    logic [3:0] sync_count;
    logic [3:0] loss_count;
  } cpr_cfg_t;

  // active configuration of the adaptation
  typedef struct packed {
    logic [3:0]  mu_cma;
    logic [3:0]  mu_dd;
    logic [3:0]  leak_shift;
    logic [15:0] cma_radius;
    logic [15:0] cma_threshold;
    logic [7:0]  cma_intervals;
    logic [11:0] degen_threshold;
  } adapt_cfg_t;

  // saturate a signed value to a symmetric or full range
  function automatic logic signed [SYM_W-1:0] sat_sym(input logic signed [31:0] value);
    if (value > (2 ** (SYM_W - 1)) - 1) return SYM_W'((2 ** (SYM_W - 1)) - 1);
    if (value < -(2 ** (SYM_W - 1))) return SYM_W'(-(2 ** (SYM_W - 1)));
    return value[SYM_W-1:0];
  endfunction

  // 16QAM level index of one component, 0 for -3 up to 3 for +3
  localparam logic signed [ROT_W-1:0] LEVEL_LOW = -ROT_W'(QAM_THRESHOLD);
  localparam logic signed [ROT_W-1:0] LEVEL_HIGH = ROT_W'(QAM_THRESHOLD);

  function automatic logic [1:0] qam_level(input logic signed [ROT_W-1:0] value);
    if (value < LEVEL_LOW) return 2'd0;
    if (value < 0) return 2'd1;
    if (value < LEVEL_HIGH) return 2'd2;
    return 2'd3;
  endfunction

  // gray code of a level index: -3 00, -1 01, +1 11, +3 10
  function automatic logic [1:0] qam_gray(input logic [1:0] level);
    return {level[1], level[1] ^ level[0]};
  endfunction

endpackage
