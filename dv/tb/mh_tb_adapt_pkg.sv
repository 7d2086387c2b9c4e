package mh_tb_adapt_pkg;

  import mh_pkg::*;
  import mh_tb_pkg::*;
  import mh_tb_tests_pkg::*;

  // register header
  import "DPI-C" function int mh_hdr_reg_count();
  import "DPI-C" function string mh_hdr_reg_name(input int index);
  import "DPI-C" function int mh_hdr_reg_access(input int index);
  import "DPI-C" function int mh_hdr_reg_place(input int index);
  import "DPI-C" function int mh_hdr_reg_addr(input int index, input int sc, input int row, input int tap);
  import "DPI-C" function int mh_hdr_reg_reset(input int index, input int num_sc, input int row, input int tap);
  import "DPI-C" function int mh_hdr_field_count(input int index);
  import "DPI-C" function string mh_hdr_field_name(input int index, input int field);
  import "DPI-C" function int mh_hdr_field_shift(input int index, input int field);
  import "DPI-C" function int mh_hdr_field_mask(input int index, input int field);
  import "DPI-C" function int mh_hdr_const(input string name);
  import "DPI-C" function int mh_hdr_sc_cfg_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_state_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_snr_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_weight_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_slips_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_reseeds_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_offset_addr(input int sc);
  import "DPI-C" function int mh_hdr_sc_addr(input int sc, input int offset);
  import "DPI-C" function int mh_hdr_coef_prog_addr(input int sc, input int row, input int tap);
  import "DPI-C" function int mh_hdr_coef_adapt_addr(input int sc, input int row, input int tap);
  import "DPI-C" function int mh_hdr_coef_index(input int sc, input int row, input int tap);
  import "DPI-C" function int mh_hdr_coef_reset(input int row, input int tap);
  import "DPI-C" function int mh_hdr_coef_word(input int re, input int im);
  import "DPI-C" function int mh_hdr_sc_cfg_word(input int skew, input int soft_scale, input int mode);
  import "DPI-C" function int mh_model_shadow_read(input int addr);

  // error counting against the transmitted symbols
  import "DPI-C" function void mh_score_reset(input int id);
  import "DPI-C" function void mh_score_word(input int id, input int word, input int skew[8], input int out_valid[8],
                                             input int out_hard[64]);
  import "DPI-C" function void mh_score_result(input int id, input int sc, output real symbols,
                                               output real symbol_errors, output real bit_errors);

  localparam int SCORE_ID = 3;
  localparam int SWAP_SCORE_ID = 2;
  localparam int ADAPT_INTERVAL_WORDS = PILOT_PERIOD_WORDS;

  import "DPI-C" function int mh_adapt_read(input int addr, input int clock);
  import "DPI-C" function int mh_adapt_restore(input int clock, input int sc);
  import "DPI-C" function int mh_adapt_loop_delay();
  import "DPI-C" function void mh_model_phasor(input int phase, output int c, output int s);

  // gradient update and mode in use of every subcarrier, in the clock the testbench samples
  logic [NUM_SC_MAX-1:0] probe_update;
  logic [NUM_SC_MAX-1:0][1:0] probe_mode;
  bit state_checks;
  int state_errors;
  import "DPI-C" function int mh_adapt_probe(input string name, input int word, input int sc, input int row,
                                            input int tap);

  // access kinds and placements of the header table
  localparam int HDR_RW = 1;
  localparam int HDR_RO = 2;
  localparam int HDR_WO = 3;
  localparam int HDR_COMMIT = 4;
  localparam int PLACE_GLOBAL = 0;
  localparam int PLACE_SC = 1;
  localparam int PLACE_COEF_PROG = 2;
  localparam int PLACE_COEF_ADAPT = 3;

  // one register instance of the header
  typedef struct {
    int index;
    int addr;
    bit [31:0] reset;
    int access;
    string name;
  } hdr_reg_t;

  class mh_adapt_test extends mh_test;
    hdr_reg_t instances[$];
    int chan_base;

    function new(mh_env env, string name);
      super.new(env, name);
      state_checks = 1;
      state_errors = 0;
    endfunction

    // the coefficient state compared in every clock by the bound probe
    function void check_state();
      if (state_errors > 0) env.error($sformatf("%0d coefficient state mismatches against the model", state_errors));
    endfunction

    function void build_instances();
      hdr_reg_t entry;
      int rows;
      int taps;
      int count;
      instances.delete();
      for (int index = 0; index < mh_hdr_reg_count(); index++) begin
        case (mh_hdr_reg_place(index))
          PLACE_GLOBAL: begin
            count = 1;
            rows = 1;
            taps = 1;
          end
          PLACE_SC: begin
            count = env.num_sc;
            rows = 1;
            taps = 1;
          end
          default: begin
            count = env.num_sc;
            rows = mh_hdr_const("NUM_ROWS");
            taps = mh_hdr_const("NUM_TAPS");
          end
        endcase
        for (int sc = 0; sc < count; sc++) begin
          for (int row = 0; row < rows; row++) begin
            for (int tap = 0; tap < taps; tap++) begin
              entry.index = index;
              entry.addr = mh_hdr_reg_addr(index, sc, row, tap);
              entry.reset = mh_hdr_reg_reset(index, env.num_sc, row, tap);
              entry.access = mh_hdr_reg_access(index);
              entry.name = mh_hdr_reg_place(index) == PLACE_GLOBAL ? mh_hdr_reg_name(index)
                  : $sformatf("%s[%0d][%0d][%0d]", mh_hdr_reg_name(index), sc, row, tap);
              instances.push_back(entry);
            end
          end
        end
      end
    endfunction

    // SC_ENABLE and COMMIT.LOAD hold one bit per subcarrier of the build, although their header fields are 8 bits wide
    function bit [31:0] field_mask(int index, int field);
      bit [31:0] mask = mh_hdr_field_mask(index, field);
      if (mh_hdr_reg_name(index) == "SC_ENABLE" || mh_hdr_field_name(index, field) == "LOAD")
        mask &= ((32'h1 << env.num_sc) - 1) << mh_hdr_field_shift(index, field);
      return mask;
    endfunction

    function bit [31:0] field_union(int index);
      bit [31:0] mask = '0;
      for (int field = 0; field < mh_hdr_field_count(index); field++) mask |= field_mask(index, field);
      return mask;
    endfunction

    task write_sc_cfg(int sc, int skew, int soft_scale, int mode);
      write(mh_hdr_sc_cfg_addr(sc), mh_hdr_sc_cfg_word(skew, soft_scale, mode));
    endtask

    task write_coef(int sc, int row, int tap, int re, int im);
      write(mh_hdr_coef_prog_addr(sc, row, tap), mh_hdr_coef_word(re, im));
    endtask

    function int reg_addr_of(string name);
      for (int index = 0; index < mh_hdr_reg_count(); index++)
        if (mh_hdr_reg_name(index) == name) return mh_hdr_reg_addr(index, 0, 0, 0);
      env.error($sformatf("register %s missing from the header", name));
      return 'hFFC;
    endfunction

    function bit [31:0] reset_of(string name);
      for (int index = 0; index < mh_hdr_reg_count(); index++)
        if (mh_hdr_reg_name(index) == name) return mh_hdr_reg_reset(index, env.num_sc, 0, 0);
      env.error($sformatf("register %s missing from the header", name));
      return '0;
    endfunction

    // a datapath reset that keeps the channel running, which then leads the word count
    task restart_datapath(int count);
      chan_base += env.word + 1;
      datapath_reset(count);
    endtask

    task set_mode(int sc, int mode, int soft_scale = 'h20);
      write_sc_cfg(sc, 0, soft_scale, mode);
    endtask

    task set_all_modes(int mode);
      for (int sc = 0; sc < env.num_sc; sc++) set_mode(sc, mode);
    endtask

    // Clocks with the output words counted against the transmitted symbols. Blind equalization
    // can swap the polarizations, so the words are also counted with X and Y exchanged.
    task run_scored(int count);
      int zero_skew[8] = '{default: 0};
      int swapped[64];
      repeat (count) begin
        env.clock();
        if (env.word < LAT_TOTAL) continue;
        mh_score_word(SCORE_ID, chan_base + env.word - LAT_TOTAL, zero_skew, env.seen.valid, env.seen.hard);
        for (int sc = 0; sc < NUM_SC_MAX; sc++)
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            swapped[sc*8+lane] = env.seen.hard[sc*8+4+lane];
            swapped[sc*8+4+lane] = env.seen.hard[sc*8+lane];
          end
        mh_score_word(SWAP_SCORE_ID, chan_base + env.word - LAT_TOTAL, zero_skew, env.seen.valid, swapped);
      end
    endtask

    task start_score();
      mh_score_reset(SCORE_ID);
      mh_score_reset(SWAP_SCORE_ID);
    endtask

    function real bit_error_rate(int sc);
      real symbols;
      real symbol_errors;
      real bit_errors;
      real direct;
      real exchanged;
      mh_score_result(SCORE_ID, sc, symbols, symbol_errors, bit_errors);
      direct = symbols > 0 ? bit_errors / (4.0 * symbols) : 1.0;
      mh_score_result(SWAP_SCORE_ID, sc, symbols, symbol_errors, bit_errors);
      exchanged = symbols > 0 ? bit_errors / (4.0 * symbols) : 1.0;
      return direct < exchanged ? direct : exchanged;
    endfunction

    task check_ber(string label, real limit);
      real ber;
      for (int sc = 0; sc < env.num_sc; sc++) begin
        ber = bit_error_rate(sc);
        env.note($sformatf("%s: sc %0d BER %0.2e", label, sc, ber));
        if (ber > limit) env.error($sformatf("%s: sc %0d BER %0.2e above %0.1e", label, sc, ber, limit));
      end
    endtask

    // adapted taps through the header, summed per row as the response at DC
    task read_row_sums(int sc, output real sum_re[NUM_ROWS], output real sum_im[NUM_ROWS],
                       output bit [31:0] taps[NUM_COEF]);
      bit [31:0] data;
      for (int row = 0; row < NUM_ROWS; row++) begin
        sum_re[row] = 0.0;
        sum_im[row] = 0.0;
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          read_value(mh_hdr_coef_adapt_addr(sc, row, tap), data);
          taps[row*NUM_TAPS+tap] = data;
          sum_re[row] += real'(sext(data & 32'hFFF, COEF_W)) / COEF_ONE;
          sum_im[row] += real'(sext((data >> 16) & 32'hFFF, COEF_W)) / COEF_ONE;
        end
      end
    endtask

    // Gains of the adapted equalizer through the channel's Jones matrix
    // [[cos(t) e^(j p), -sin(t)], [sin(t), cos(t) e^(-j p)]], output by input.
    task read_gains(int sc, real pol_theta, real pol_phi, output real g_re[4], output real g_im[4]);
      real sum_re[NUM_ROWS];
      real sum_im[NUM_ROWS];
      bit [31:0] taps[NUM_COEF];
      real j_re[4];
      real j_im[4];
      j_re = '{$cos(pol_theta) * $cos(pol_phi), -$sin(pol_theta), $sin(pol_theta), $cos(pol_theta) * $cos(pol_phi)};
      j_im = '{$cos(pol_theta) * $sin(pol_phi), 0.0, 0.0, -$cos(pol_theta) * $sin(pol_phi)};
      read_row_sums(sc, sum_re, sum_im, taps);
      for (int out = 0; out < 2; out++)
        for (int in = 0; in < 2; in++) begin
          g_re[out*2+in] = 0.0;
          g_im[out*2+in] = 0.0;
          for (int k = 0; k < 2; k++) begin
            g_re[out*2+in] += sum_re[out*2+k] * j_re[k*2+in] - sum_im[out*2+k] * j_im[k*2+in];
            g_im[out*2+in] += sum_re[out*2+k] * j_im[k*2+in] + sum_im[out*2+k] * j_re[k*2+in];
          end
        end
    endtask

    // crosstalk against the channel, whichever output order fits better
    task check_separation(string label, real pol_theta, real pol_phi, real limit);
      real g_re[4];
      real g_im[4];
      real power[4];
      real ratio;
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_gains(sc, pol_theta, pol_phi, g_re, g_im);
        foreach (power[k]) power[k] = g_re[k] * g_re[k] + g_im[k] * g_im[k];
        ratio = (power[1] + power[2]) / (power[0] + power[3] + 1e-9);
        if (ratio > 1.0) ratio = (power[0] + power[3]) / (power[1] + power[2] + 1e-9);
        env.note($sformatf("%s: sc %0d crosstalk %0.3f, output powers %0.2f %0.2f %0.2f %0.2f", label, sc, ratio,
                           power[0], power[1], power[2], power[3]));
        if (ratio > limit) env.error($sformatf("%s: sc %0d crosstalk %0.3f above %0.3f", label, sc, ratio, limit));
      end
    endtask

    // Phase of output Y against output X through the channel, in degrees. The decisions of 16QAM
    // cannot tell a quarter turn, so the phase is folded into -45 to 45 degrees.
    task read_row_phase(int sc, real pol_theta, real pol_phi, output real degrees);
      real g_re[4];
      real g_im[4];
      int x;
      int y;
      real phase;
      read_gains(sc, pol_theta, pol_phi, g_re, g_im);
      x = g_re[0] ** 2 + g_im[0] ** 2 >= g_re[1] ** 2 + g_im[1] ** 2 ? 0 : 1;
      y = g_re[3] ** 2 + g_im[3] ** 2 >= g_re[2] ** 2 + g_im[2] ** 2 ? 3 : 2;
      phase = $atan2(g_im[y] * g_re[x] - g_re[y] * g_im[x], g_re[y] * g_re[x] + g_im[y] * g_im[x]);
      while (phase > TWO_PI / 8.0) phase -= TWO_PI / 4.0;
      while (phase <= -TWO_PI / 8.0) phase += TWO_PI / 4.0;
      degrees = phase * 360.0 / TWO_PI;
    endtask

    task check_row_phase(string label, int sc, real pol_theta, real pol_phi, real limit);
      real degrees;
      read_row_phase(sc, pol_theta, pol_phi, degrees);
      env.note($sformatf("%s: sc %0d output Y %0.1f degrees from output X", label, sc, degrees));
      if (degrees > limit || degrees < -limit)
        env.error($sformatf("%s: sc %0d rows %0.1f degrees apart, at most %0.1f allowed", label, sc, degrees, limit));
    endtask

    task read_state(int sc, output int mode, output bit acquiring, output bit tracking);
      bit [31:0] data;
      read_value(mh_hdr_sc_state_addr(sc), data);
      mode = int'(data[1:0]);
      acquiring = data[2];
      tracking = data[3];
    endtask

    // both outputs on the X input: row YX copies row XX and row YY copies row XY
    task write_degenerate_taps(int sc);
      for (int row = 0; row < NUM_ROWS; row++)
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          if (tap != CENTER_TAP) write_coef(sc, row, tap, 0, 0);
          else if (row == ROW_XX || row == ROW_YX) write_coef(sc, row, tap, 900, 120);
          else write_coef(sc, row, tap, 0, 0);
        end
    endtask

    // A converged degenerate solution: both rows invert the channel for its X input, so both outputs carry
    // the same clean symbols. The re-seed then writes exactly the channel's inverse into rows YX and YY.
    task write_degenerate_channel_taps(int sc);
      int coef_re[NUM_COEF];
      int coef_im[NUM_COEF];
      mh_chan_taps(sc, coef_re, coef_im);
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        write_coef(sc, ROW_XX, tap, coef_re[ROW_XX*NUM_TAPS+tap], coef_im[ROW_XX*NUM_TAPS+tap]);
        write_coef(sc, ROW_XY, tap, coef_re[ROW_XY*NUM_TAPS+tap], coef_im[ROW_XY*NUM_TAPS+tap]);
        write_coef(sc, ROW_YX, tap, coef_re[ROW_XX*NUM_TAPS+tap], coef_im[ROW_XX*NUM_TAPS+tap]);
        write_coef(sc, ROW_YY, tap, coef_re[ROW_XY*NUM_TAPS+tap], coef_im[ROW_XY*NUM_TAPS+tap]);
      end
    endtask

    // rows XX and XY invert the channel turned by an angle, and rows YX and YY copy them
    task write_turned_degenerate_taps(int sc, real angle);
      int coef_re[NUM_COEF];
      int coef_im[NUM_COEF];
      int re;
      int im;
      mh_chan_taps(sc, coef_re, coef_im);
      for (int row = ROW_XX; row <= ROW_XY; row++)
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          re = int'(coef_re[row*NUM_TAPS+tap] * $cos(angle) - coef_im[row*NUM_TAPS+tap] * $sin(angle));
          im = int'(coef_re[row*NUM_TAPS+tap] * $sin(angle) + coef_im[row*NUM_TAPS+tap] * $cos(angle));
          write_coef(sc, row, tap, re, im);
          write_coef(sc, row + ROW_YX, tap, re, im);
        end
    endtask

    // rows YX and YY of the model's state changed at the end of clock t
    function bit rows_moved(int sc, int t);
      for (int row = ROW_YX; row <= ROW_YY; row++)
        for (int tap = 0; tap < NUM_TAPS; tap++)
          if (mh_adapt_probe("adapt_state_re", t - 1, sc, row, tap) !=
                  mh_adapt_probe("adapt_state_re", t - 2, sc, row, tap) ||
              mh_adapt_probe("adapt_state_im", t - 1, sc, row, tap) !=
                  mh_adapt_probe("adapt_state_im", t - 2, sc, row, tap))
            return 1;
      return 0;
    endfunction

    // The degenerate rule of the specification on the coefficients that mh_eq uses for a word, taken from the
    // model, which the bound probe holds equal to the design in every clock.
    function bit degenerate_taps(int sc, int word, int threshold);
      longint m_re[NUM_ROWS];
      longint m_im[NUM_ROWS];
      longint det_re;
      longint det_im;
      longint n_x;
      longint n_y;
      for (int row = 0; row < NUM_ROWS; row++) begin
        m_re[row] = 0;
        m_im[row] = 0;
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          m_re[row] += longint'(mh_adapt_probe("adapt_coef_re", word, sc, row, tap));
          m_im[row] += longint'(mh_adapt_probe("adapt_coef_im", word, sc, row, tap));
        end
        m_re[row] = m_re[row] >>> 6;
        m_im[row] = m_im[row] >>> 6;
      end
      det_re = m_re[ROW_XX] * m_re[ROW_YY] - m_im[ROW_XX] * m_im[ROW_YY] - m_re[ROW_XY] * m_re[ROW_YX] +
          m_im[ROW_XY] * m_im[ROW_YX];
      det_im = m_re[ROW_XX] * m_im[ROW_YY] + m_im[ROW_XX] * m_re[ROW_YY] - m_re[ROW_XY] * m_im[ROW_YX] -
          m_im[ROW_XY] * m_re[ROW_YX];
      n_x = m_re[ROW_XX] ** 2 + m_im[ROW_XX] ** 2 + m_re[ROW_XY] ** 2 + m_im[ROW_XY] ** 2;
      n_y = m_re[ROW_YX] ** 2 + m_im[ROW_YX] ** 2 + m_re[ROW_YY] ** 2 + m_im[ROW_YY] ** 2;
      return ((det_re * det_re + det_im * det_im) << 24) < longint'(threshold) * threshold * n_x * n_y;
    endfunction

    // Clocks in which every subcarrier that sits on a degenerate solution in DD-LMS must be re-seeded. A re-seed
    // is followed by up to 80 clocks of wait and alignment without a check, so 8 intervals are allowed.
    int degenerate_run[NUM_SC_MAX];
    bit degenerate_seen[NUM_SC_MAX];

    task watch_degenerate(int count, int threshold);
      int mode;
      bit degenerate;
      int last_mode[NUM_SC_MAX] = '{default: -1};
      bit last_degenerate[NUM_SC_MAX] = '{default: 0};
      degenerate_run = '{default: 0};
      degenerate_seen = '{default: 0};
      for (int done = 0; done < count; done++) begin
        env.clock();
        if (env.word < 2 || env.word % ADAPT_INTERVAL_WORDS != 0) continue;
        for (int sc = 0; sc < env.num_sc; sc++) begin
          mode = mh_adapt_probe("adapt_mode", env.word - 2, sc, 0, 0);
          degenerate = degenerate_taps(sc, env.word - 2, threshold);
          if (mode != last_mode[sc] || degenerate != last_degenerate[sc])
            env.note($sformatf("word %0d sc %0d: mode in use %0d, taps %0s", env.word - 2, sc, mode,
                               degenerate ? "degenerate" : "separated"));
          last_mode[sc] = mode;
          last_degenerate[sc] = degenerate;
          if (mode == int'(MODE_DD) && degenerate) begin
            degenerate_seen[sc] = 1;
            degenerate_run[sc]++;
            if (degenerate_run[sc] == 9)
              env.error($sformatf("sc %0d: degenerate in DD-LMS for %0d intervals without a re-seed, word %0d", sc,
                                  degenerate_run[sc], env.word));
          end else begin
            degenerate_run[sc] = 0;
          end
        end
      end
    endtask

    task read_reseeds(int sc, output int count);
      bit [31:0] data;
      read_value(mh_hdr_sc_reseeds_addr(sc), data);
      count = int'(data[15:0]);
    endtask

    task check_mode(string label, int expected);
      int mode;
      bit acquiring;
      bit tracking;
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_state(sc, mode, acquiring, tracking);
        env.note($sformatf("%s: sc %0d mode in use %0d, acquiring %0b", label, sc, mode, acquiring));
        if (mode != expected) env.error($sformatf("%s: sc %0d mode in use %0d, expected %0d", label, sc, mode, expected));
        if (acquiring != (mode == int'(MODE_CMA)))
          env.error($sformatf("%s: sc %0d ACQUIRING %0b in mode %0d", label, sc, acquiring, mode));
      end
    endtask

    // reads of the adaptation status are also held against the model
    task read_value(int addr, output bit [31:0] data);
      mh_apb_item item = post(0, addr);
      int expected;
      bit [31:0] mask;
      finish_item(item);
      data = item.rdata;
      if (item.slverr) env.error($sformatf("read of 0x%03x answered with an error", addr));
      if (!env.rst_n_ctl || item.slverr) return;
      expected = mh_adapt_read(addr, item.done_word);
      if (expected < 0) return;
      mask = (addr >= ADDR_SC_BASE && addr < ADDR_TAP_BASE && (addr - ADDR_SC_BASE) % SC_STRIDE == SC_STATE) ? 32'hF : '1;
      if ((data & mask) != (32'(expected) & mask))
        env.error($sformatf("read 0x%03x in word %0d: model 0x%08x, seen 0x%08x (mask 0x%08x)", addr,
                            item.done_word, expected, data, mask));
    endtask
  endclass

  // every register and field through the header
  class t_regs extends mh_adapt_test;
    int load_word;
    int earlier;
    int later;
    bit earlier_valid;
    bit later_valid;
    bit load_measured;
    int load_step;
    int words_watched;
    int first_watched;
    int last_watched;
    int word_gaps;
    int held_words;
    int signal_holds;
    int psi_lanes;

    function new(mh_env env);
      super.new(env, "t_regs");
      load_word = -1;
      first_watched = -1;
      last_watched = -1;
    endfunction

    // same windows and measure as t_load_all
    function void measure_load();
      load_measured = 1;
      if (!earlier_valid || !later_valid) begin
        env.error($sformatf("load on word %0d: common phase not measured against the channel", load_word));
        return;
      end
      load_step = quarter_distance(later - earlier);
      env.note($sformatf("load of every subcarrier on word %0d: common phase step %0d LSB (%0d to %0d)", load_word,
                         load_step, earlier, later));
      if (load_step > PHASE_STEP_LIMIT || load_step < -PHASE_STEP_LIMIT)
        env.error($sformatf("load on word %0d: common phase moved %0d LSB against the channel", load_word, load_step), "step");
    endfunction

    // The model's probes of a word are read once the model has stepped past it, as the step
    // check reads them, because a probe not yet computed reads zero and would look like an anchor.
    function void watch_word();
      int aligned = env.word - PROBE_PHASE_CLOCK;
      int model_word = env.word - (env.model.lag + 1 > PROBE_PILOT_CLOCK ? env.model.lag + 1 : PROBE_PILOT_CLOCK);
      bit [7:0] every = 8'((1 << env.num_sc) - 1);

      // load of every subcarrier
      if (load_word < 0 && env.last_commit_word > 0 && (env.last_commit_load & every) == every)
        load_word = env.last_commit_word;
      if (load_word >= 0 && aligned == load_word - t_load_all::BEFORE_LAST)
        earlier_valid = env.invariants.raw_window_mean(aligned, t_load_all::BEFORE_FIRST - t_load_all::BEFORE_LAST + 1,
                                                       earlier);
      if (load_word >= 0 && aligned == load_word + t_load_all::AFTER_LAST) begin
        later_valid = env.invariants.raw_window_mean(aligned, t_load_all::AFTER_LAST - t_load_all::AFTER_FIRST + 1, later);
        measure_load();
      end

      // holds on psi
      if (model_word < 0) return;
      words_watched++;
      if (last_watched >= 0 && model_word != last_watched + 1) word_gaps++;
      if (first_watched < 0) first_watched = model_word;
      last_watched = model_word;
      if (env.invariants.phase_held(model_word)) begin
        held_words++;
        if (env.predictor.carries_signal(model_word)) begin
          signal_holds++;
          if (signal_holds <= 4)
            env.error($sformatf("aligned word %0d: common phase held on psi while an enabled subcarrier carries signal", model_word));
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        bit contributed = 0;
        for (int sc = 0; sc < env.num_sc; sc++)
          contributed |= mh_model_probe("keep", model_word, sc, 0, l) != 0 && mh_model_probe("weight", model_word, sc, 0, 0) != 0;
        if (!contributed && mh_model_probe("anchor_sc", model_word, 0, 0, l) < 0 &&
            mh_model_probe("ref_ready", model_word, 0, 0, l) != 0) begin
          psi_lanes++;
          if (psi_lanes <= 4)
            env.error($sformatf("aligned word %0d lane %0d: held on psi while reference %0d could anchor", model_word, l,
                                mh_model_probe("reference", model_word, 0, 0, 0)));
        end
      end
    endfunction

    task watch_holds();
      forever begin
        @(negedge env.vif.clk);
        #0.75;
        if (env.rst_n_ctl && env.vif.checks_on) watch_word();
      end
    endtask

    function reg_kind_e expected_kind(int access);
      case (access)
        HDR_RW: return REG_RW;
        HDR_RO: return REG_RO;
        HDR_WO: return REG_WO;
        HDR_COMMIT: return REG_COMMIT;
        default: return REG_NONE;
      endcase
    endfunction

    // header against the register map of the testbench and the package
    function void check_header();
      bit [31:0] union_mask;
      bit [31:0] seen_mask;
      int mask;
      int shift;
      if (mh_hdr_const("NUM_ROWS") != NUM_ROWS || mh_hdr_const("NUM_TAPS") != NUM_TAPS ||
          mh_hdr_const("CENTER_TAP") != CENTER_TAP || mh_hdr_const("ROW_XX") != ROW_XX ||
          mh_hdr_const("ROW_XY") != ROW_XY || mh_hdr_const("ROW_YX") != ROW_YX ||
          mh_hdr_const("ROW_YY") != ROW_YY || mh_hdr_const("COEF_ONE") != COEF_ONE ||
          mh_hdr_const("SUPERFRAME_CLOCKS") != SUPERFRAME_CLOCKS ||
          mh_hdr_const("NUM_SC_MAX") != NUM_SC_MAX)
        env.error("header geometry differs from the package");
      if (mh_hdr_const("ADAPT_MODE_FROZEN") != int'(MODE_FROZEN) || mh_hdr_const("ADAPT_MODE_CMA") != int'(MODE_CMA) ||
          mh_hdr_const("ADAPT_MODE_DD") != int'(MODE_DD) || mh_hdr_const("ADAPT_MODE_AUTO") != int'(MODE_AUTO))
        env.error("header adaptation modes differ from the package");
      if (mh_hdr_const("ID_TAG") != 'h4D48 || mh_hdr_const("ID_REVISION") != 'h01)
        env.error("header ID constants differ from the interface document");
      if (mh_hdr_const("MAP_END") != 'hC00) env.error("header map end is not 0xC00");

      for (int index = 0; index < mh_hdr_reg_count(); index++) begin
        union_mask = '0;
        for (int field = 0; field < mh_hdr_field_count(index); field++) begin
          mask = mh_hdr_field_mask(index, field);
          shift = mh_hdr_field_shift(index, field);
          if (mask == 0 || (mask & ((1 << shift) - 1)) != 0 || ((mask >> shift) & 1) == 0)
            env.error($sformatf("%s.%s: shift %0d does not start mask 0x%08x", mh_hdr_reg_name(index),
                                mh_hdr_field_name(index, field), shift, mask));
          if ((union_mask & mask) != 0)
            env.error($sformatf("%s.%s overlaps another field", mh_hdr_reg_name(index),
                                mh_hdr_field_name(index, field)));
          union_mask |= mask;
        end
      end

      foreach (instances[k]) begin
        if (env.regs.kind(instances[k].addr) != expected_kind(instances[k].access))
          env.error($sformatf("%s at 0x%03x: header kind %0d, register map kind %s", instances[k].name,
                              instances[k].addr, instances[k].access, env.regs.kind(instances[k].addr).name()));
        if (instances[k].access == HDR_RW) begin
          seen_mask = field_union(instances[k].index);
          if (env.regs.write_mask(instances[k].addr) != seen_mask)
            env.error($sformatf("%s: header fields 0x%08x, register map mask 0x%08x", instances[k].name,
                                seen_mask, env.regs.write_mask(instances[k].addr)));
        end
        for (int j = 0; j < k; j++)
          if (instances[j].addr == instances[k].addr)
            env.error($sformatf("%s and %s share address 0x%03x", instances[j].name, instances[k].name,
                                instances[k].addr));
      end

      // helper macros against the generic ones
      for (int sc = 0; sc < env.num_sc; sc++) begin
        if (mh_hdr_sc_cfg_addr(sc) != mh_hdr_sc_addr(sc, 'h00) || mh_hdr_sc_state_addr(sc) != mh_hdr_sc_addr(sc, 'h04) ||
            mh_hdr_sc_snr_addr(sc) != mh_hdr_sc_addr(sc, 'h08) || mh_hdr_sc_weight_addr(sc) != mh_hdr_sc_addr(sc, 'h0C) ||
            mh_hdr_sc_slips_addr(sc) != mh_hdr_sc_addr(sc, 'h10) || mh_hdr_sc_reseeds_addr(sc) != mh_hdr_sc_addr(sc, 'h14) ||
            mh_hdr_sc_offset_addr(sc) != mh_hdr_sc_addr(sc, 'h18) || mh_hdr_sc_cfg_addr(sc) != sc_addr(sc, SC_CFG))
          env.error($sformatf("subcarrier %0d address macros disagree", sc));
        for (int row = 0; row < NUM_ROWS; row++)
          for (int tap = 0; tap < NUM_TAPS; tap++) begin
            if (mh_hdr_coef_prog_addr(sc, row, tap) != tap_addr(sc, row, tap) ||
                mh_hdr_coef_adapt_addr(sc, row, tap) != mh_hdr_const("COEF_ADAPT_BASE") + mh_hdr_coef_index(sc, row, tap) ||
                mh_hdr_coef_prog_addr(sc, row, tap) != mh_hdr_const("COEF_PROG_BASE") + sc * mh_hdr_const("COEF_SC_STRIDE") +
                row * mh_hdr_const("COEF_ROW_STRIDE") + tap * mh_hdr_const("COEF_TAP_STRIDE"))
              env.error($sformatf("coefficient address macros disagree at sc %0d row %0d tap %0d", sc, row, tap));
            if (mh_hdr_coef_reset(row, tap) != int'(identity_tap(row, tap)))
              env.error($sformatf("header coefficient reset of row %0d tap %0d is not the identity", row, tap));
          end
      end
      if (mh_hdr_coef_word(-1, 1) != 'h0001_0FFF) env.error("header coefficient fields misplaced");
      if (mh_hdr_sc_cfg_word(63, 255, 3) != 'h3_FF3F) env.error("header SC_CFG fields misplaced");
      if (mh_hdr_const("SC_BASE") != ADDR_SC_BASE || mh_hdr_const("SC_STRIDE") != SC_STRIDE)
        env.error("header subcarrier block differs from the interface document");
    endfunction

    function bit mapped(int addr);
      foreach (instances[k]) if (instances[k].addr == addr) return 1;
      return 0;
    endfunction

    // reset values, with the datapath in reset so that status reads their reset values
    task check_reset_values();
      bit [31:0] data;
      bit [31:0] fields;
      bit [31:0] modelled;
      foreach (instances[k]) begin
        fields = field_union(instances[k].index);
        modelled = mh_model_shadow_read(instances[k].addr);

        // the model keeps SC_ENABLE at 0xFF and masks it by the build, so only field bits are compared
        if (instances[k].access == HDR_RW && (modelled & fields) != (instances[k].reset & fields))
          env.error($sformatf("%s: header reset 0x%08x, model reset 0x%08x", instances[k].name, instances[k].reset,
                              modelled));

        read_value(instances[k].addr, data);
        if (data != instances[k].reset)
          env.error($sformatf("%s reads 0x%08x in reset, header reset 0x%08x", instances[k].name, data,
                              instances[k].reset));
      end
    endtask

    // each field of each read-write register alone, then reserved bits and byte strobes
    task check_fields();
      bit [31:0] data;
      bit [31:0] expected;
      bit [31:0] fields;
      bit [31:0] pattern;
      bit [31:0] strobe_bits;
      int index;
      foreach (instances[k]) begin
        if (instances[k].access != HDR_RW) continue;
        index = instances[k].index;
        fields = field_union(index);
        expected = instances[k].reset;
        for (int field = 0; field < mh_hdr_field_count(index); field++) begin
          pattern = field_mask(index, field);
          write(instances[k].addr, pattern);
          read_value(instances[k].addr, data);
          if (data != pattern)
            env.error($sformatf("%s.%s all ones: read 0x%08x, expected 0x%08x", instances[k].name,
                                mh_hdr_field_name(index, field), data, pattern));
        end
        write(instances[k].addr, 32'hFFFF_FFFF);
        read_value(instances[k].addr, data);
        if (data != fields)
          env.error($sformatf("%s all ones: read 0x%08x, reserved bits must read zero (fields 0x%08x)",
                              instances[k].name, data, fields));
        expected = fields;
        for (int b = 0; b < 4; b++) begin
          pattern = env.rng.next();
          strobe_bits = 32'hFF << (8 * b);
          write(instances[k].addr, pattern, 4'(1 << b));
          expected = (expected & ~(strobe_bits & fields)) | (pattern & strobe_bits & fields);
          read_value(instances[k].addr, data);
          if (data != expected)
            env.error($sformatf("%s strobe %0d: read 0x%08x, expected 0x%08x", instances[k].name, b, data, expected));
        end
        write(instances[k].addr, instances[k].reset);
      end
    endtask

    // read-only and unmapped addresses answer with an error and change nothing
    task check_errors();
      mh_apb_item item;
      bit [31:0] old_value;
      bit [31:0] new_value;
      foreach (instances[k]) begin
        if (instances[k].access != HDR_RO) continue;
        if (k % 7 != 0 && instances[k].addr >= mh_hdr_const("COEF_ADAPT_BASE")) continue;
        read_value(instances[k].addr, old_value);
        item = post(1, instances[k].addr, ~old_value);
        finish_item(item);
        if (!item.slverr) env.error($sformatf("write to read-only %s completed without error", instances[k].name));
      end
      for (int addr = 0; addr < 'h1000; addr += 4) begin
        if (mapped(addr)) continue;
        item = post(0, addr);
        finish_item(item);
        if (!item.slverr || item.rdata != 0)
          env.error($sformatf("read of unmapped 0x%03x: error %0b data 0x%08x", addr, item.slverr, item.rdata));
        item = post(1, addr, env.rng.next());
        finish_item(item);
        if (!item.slverr) env.error($sformatf("write to unmapped 0x%03x completed without error", addr));
      end
      foreach (instances[k]) begin
        if (k % 5 != 0) continue;
        for (int offset = 1; offset < 4; offset++) begin
          item = post(0, instances[k].addr + offset);
          finish_item(item);
          if (!item.slverr) env.error($sformatf("misaligned read 0x%03x completed without error", instances[k].addr + offset));
          item = post(1, instances[k].addr + offset, 32'hFFFF_FFFF);
          finish_item(item);
          if (!item.slverr) env.error($sformatf("misaligned write 0x%03x completed without error", instances[k].addr + offset));
        end
        read_value(instances[k].addr, new_value);
      end
    endtask

    // write-one request, load mask, write-only clears
    task check_commit_fields();
      int commit_addr = mh_hdr_reg_addr(1, 0, 0, 0);
      int clear_addr = -1;
      int status_addr = -1;
      bit [31:0] data;
      int req_mask = 0;
      int load_mask = 0;
      int load_shift = 0;
      int pending_mask = 0;
      foreach (instances[k]) begin
        if (instances[k].name == "COUNT_CLEAR") clear_addr = instances[k].addr;
        if (instances[k].name == "STATUS") status_addr = instances[k].addr;
        if (instances[k].name == "COMMIT") commit_addr = instances[k].addr;
      end
      for (int index = 0; index < mh_hdr_reg_count(); index++) begin
        if (mh_hdr_reg_name(index) == "COMMIT")
          for (int field = 0; field < mh_hdr_field_count(index); field++) begin
            if (mh_hdr_field_name(index, field) == "REQ") req_mask = mh_hdr_field_mask(index, field);
            if (mh_hdr_field_name(index, field) == "LOAD") begin
              load_mask = field_mask(index, field);
              load_shift = mh_hdr_field_shift(index, field);
            end
          end
        if (mh_hdr_reg_name(index) == "STATUS")
          for (int field = 0; field < mh_hdr_field_count(index); field++)
            if (mh_hdr_field_name(index, field) == "COMMIT_PENDING") pending_mask = mh_hdr_field_mask(index, field);
      end
      if (clear_addr < 0 || status_addr < 0 || req_mask == 0 || load_mask == 0 || pending_mask == 0) begin
        env.error("COMMIT, STATUS or COUNT_CLEAR fields missing from the header");
        return;
      end

      // write-only register reads zero whatever was written
      for (int b = 0; b < 4; b++) begin
        write(clear_addr, 32'hFFFF_FFFF, 4'(1 << b));
        read_value(clear_addr, data);
        if (data != 0) env.error($sformatf("COUNT_CLEAR reads 0x%08x", data));
      end

      // load mask as a plain field, the request as write one
      wait_superframe_clock(20);
      write(commit_addr, load_mask & ~req_mask);
      read_value(commit_addr, data);
      if (data != (load_mask & ~req_mask)) env.error($sformatf("COMMIT with LOAD all ones reads 0x%08x", data));
      write(commit_addr, 32'hFFFF_FFFF & ~req_mask & ~load_mask);
      read_value(commit_addr, data);
      if (data != 0) env.error($sformatf("COMMIT with reserved bits written reads 0x%08x", data));
      write(commit_addr, (32'h1 << load_shift) | req_mask);
      read_value(commit_addr, data);
      if (data != ((32'h1 << load_shift) | req_mask)) env.error($sformatf("COMMIT pending reads 0x%08x", data));
      read_value(status_addr, data);
      if ((data & pending_mask) == 0) env.error("STATUS.COMMIT_PENDING clear with a request pending");
      write(commit_addr, (32'h2 << load_shift) & load_mask);
      read_value(commit_addr, data);
      if (data != ((((32'h3 << load_shift) & load_mask) | (32'h1 << load_shift)) | req_mask))
        env.error($sformatf("COMMIT after writing 0 to REQ while pending reads 0x%08x", data));
      while (env.pending) env.clock();
      clocks(3);
      read_value(commit_addr, data);
      if (data != 0) env.error($sformatf("COMMIT after the commit reads 0x%08x", data));
      read_value(status_addr, data);
      if ((data & pending_mask) != 0) env.error("STATUS.COMMIT_PENDING set after the commit");
    endtask

    task body();
      int commit_word;
      mh_chan_set("snr_db", 20.0);
      mh_chan_set("linewidth_hz", 150e3);
      build_instances();
      check_header();
      power_up();
      check_reset_values();
      // At one or two subcarriers the commit of check_commit_fields loads every subcarrier, so the
      // reference carries the common phase through its own restore and nothing may hold.
      if (env.num_sc <= 2) begin
        fork
          watch_holds();
        join_none
      end
      release_datapath();
      clocks(50);
      check_fields();
      check_errors();
      check_commit_fields();
      commit_word = env.last_commit_word;
      clocks(words - env.word);
      check_state();
      if (env.num_sc <= 2) begin
        env.note($sformatf("%0d aligned words checked for a hold, %0d held, %0d of them with signal, %0d lanes held while the reference could anchor",
                           words_watched, held_words, signal_holds, psi_lanes));
        if (load_word != commit_word)
          env.error($sformatf("load of every subcarrier seen on word %0d, committed on word %0d", load_word, commit_word));
        else if (!load_measured)
          env.error($sformatf("no common phase step measured after the load on word %0d", load_word));
        if (word_gaps != 0 || first_watched < 0 || first_watched > commit_word - t_load_all::BEFORE_FIRST ||
            last_watched < commit_word + t_load_all::AFTER_LAST)
          env.error($sformatf("aligned words %0d to %0d checked for a hold with %0d gaps, words %0d to %0d required", first_watched,
                              last_watched, word_gaps, commit_word - t_load_all::BEFORE_FIRST, commit_word + t_load_all::AFTER_LAST));
      end
    endtask
  endclass

  // CMA from identity taps under a random polarization rotation
  class t_cma extends mh_adapt_test;
    function new(mh_env env);
      super.new(env, "t_cma");
    endfunction

    task body();
      real theta = 0.3 + 0.9 * env.rng.uniform();
      real phi = 1.5 * env.rng.uniform();
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("freq_offset_hz", 30e6);
      mh_chan_set("pol_theta", theta);
      mh_chan_set("pol_phi", phi);
      mh_chan_set("snr_db", 18.0);
      env.note($sformatf("polarization angle %0.3f rad, phase %0.3f rad", theta, phi));
      power_up();
      set_all_modes(int'(MODE_CMA));
      release_datapath();
      clocks(words - 2000);
      check_mode("after CMA", int'(MODE_CMA));
      check_separation("after CMA", theta, phi, 0.1);
      clocks(words - env.word);
      check_state();
    endtask
  endclass

  // automatic switch from CMA to DD-LMS with a 45 degree X/Y phase difference
  class t_auto_switch extends mh_adapt_test;
    function new(mh_env env);
      super.new(env, "t_auto_switch");
      min_sc = 2;
    endfunction

    // a rotation drawn from the seed, then a steep one
    task body();
      real thetas[2];
      real phi = 3.14159265 / 8.0;
      int segment = words / 2;
      thetas[0] = 0.3 + 0.6 * env.rng.uniform();
      thetas[1] = 1.2;
      power_up();
      foreach (thetas[k]) begin
        if (k > 0) begin
          env.rst_n_ctl = 0;
          clocks(4);
        end
        env.source.new_channel(seed + k);
        mh_chan_set("linewidth_hz", 150e3);
        mh_chan_set("freq_offset_hz", k == 0 ? -20e6 : 25e6);
        mh_chan_set("pol_theta", thetas[k]);
        mh_chan_set("pol_phi", phi);
        mh_chan_set("snr_db", 18.0);
        env.note($sformatf("polarization angle %0.3f rad, X/Y phase difference 45 degrees", thetas[k]));
        set_all_modes(int'(MODE_AUTO));
        release_datapath();
        clocks(segment - 3400);
        check_mode("after the switch", int'(MODE_DD));
        start_score();
        run_scored(2500);
        check_ber("DD-LMS after the switch", 1e-2);
        check_separation("DD-LMS after the switch", thetas[k], phi, 0.05);
        while (env.word < segment - 4) env.clock();
      end
      check_state();
      min_compared = longint'(2 * segment - 100) * NUM_LANES * NUM_POL * env.num_sc * 8 / 10;
    endtask
  endclass

  // DD-LMS tracking a slowly turning polarization at 50 MHz and more
  class t_dd_offset extends mh_adapt_test;
    function new(mh_env env);
      super.new(env, "t_dd_offset");
      min_sc = 2;
    endfunction

    // DD-LMS from the reset at 50 and 90 MHz, then at 90 MHz switched on once the loop is locked
    task body();
      real offsets[3] = '{50e6, 90e6, 90e6};
      int segment = words / 3;
      real theta;
      string label;
      power_up();
      foreach (offsets[k]) begin
        theta = 0.5 + 0.2 * k;
        label = k == 2 ? "DD-LMS at 90 MHz after lock" : $sformatf("DD-LMS at %0.0f MHz", offsets[k] / 1e6);
        if (k > 0) begin
          env.rst_n_ctl = 0;
          clocks(4);
        end
        env.source.new_channel(seed + k);
        mh_chan_set("linewidth_hz", 150e3);
        mh_chan_set("freq_offset_hz", offsets[k]);
        mh_chan_set("pol_theta", theta);
        mh_chan_set("pol_phi", 0.4);
        mh_chan_set("pol_rate", 2e-6);
        mh_chan_set("snr_db", 18.0);
        program_channel_taps();
        set_all_modes(k == 2 ? int'(MODE_FROZEN) : int'(MODE_DD));
        release_datapath();
        if (k == 2) begin
          env.clear_lock_tracking();
          poll_for_lock(2000);
          if (env.first_lock_word < 0) env.error("no lock within 2000 words at 90 MHz");
          set_all_modes(int'(MODE_DD));
          commit(8'h0);
        end
        while (env.word < segment - 3000) env.clock();
        start_score();
        run_scored(2500);
        check_ber(label, 1e-2);
        check_separation(label, theta + 2e-6 * 4.0 * env.word, 0.4, 0.05);
        check_mode(label, int'(MODE_DD));
        while (env.word < segment - 4) env.clock();
      end
      check_state();
      min_compared = longint'(3 * segment - 200) * NUM_LANES * NUM_POL * env.num_sc * 8 / 10;
    endtask
  endclass

  // a degenerate solution detected, re-seeded, counted and recovered
  class t_degenerate extends mh_adapt_test;
    function new(mh_env env);
      super.new(env, "t_degenerate");
    endfunction

    task body();
      real theta = 0.6;
      real phi = 0.3;
      int count;
      int first_count[8];
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("freq_offset_hz", 10e6);
      mh_chan_set("pol_theta", theta);
      mh_chan_set("pol_phi", phi);
      mh_chan_set("snr_db", 18.0);
      power_up();
      for (int sc = 0; sc < env.num_sc; sc++) write_degenerate_taps(sc);
      set_all_modes(int'(MODE_AUTO));
      release_datapath();
      clocks(words / 2);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_reseeds(sc, first_count[sc]);
        env.note($sformatf("sc %0d: %0d re-seeds from degenerate taps", sc, first_count[sc]));
        if (first_count[sc] == 0) env.error($sformatf("sc %0d: degenerate taps never re-seeded", sc));
      end
      check_mode("after the re-seed", int'(MODE_DD));
      check_separation("after the re-seed", theta, phi, 0.05);

      // counters cleared, then a degenerate load on one subcarrier mid-traffic
      write(reg_addr_of("COUNT_CLEAR"), 32'hFF00);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_reseeds(sc, count);
        if (count != 0) env.error($sformatf("sc %0d: SC_RESEEDS %0d after the clear", sc, count));
      end
      write_degenerate_taps(env.num_sc - 1);
      commit(8'(1 << (env.num_sc - 1)));
      clocks(words / 4);
      read_reseeds(env.num_sc - 1, count);
      if (count == 0) env.error("degenerate load mid-traffic never re-seeded");
      start_score();
      run_scored(words - env.word - 200);
      check_ber("after the second re-seed", 1e-2);
      clocks(words - env.word);
      check_state();
    endtask
  endclass

  // leakage pulls weakly adapted taps towards zero
  class t_leakage extends mh_adapt_test;
    function new(mh_env env);
      super.new(env, "t_leakage");
    endfunction

    task body();
      real sum_re[NUM_ROWS];
      real sum_im[NUM_ROWS];
      bit [31:0] taps[NUM_COEF];
      real before_gain[8];
      real gain;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("pol_theta", 0.5);
      mh_chan_set("snr_db", 20.0);
      power_up();
      program_channel_taps();
      write(ADDR_ADAPT_STEP, 32'h0FF);
      set_all_modes(int'(MODE_DD));
      release_datapath();
      clocks(3000);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_row_sums(sc, sum_re, sum_im, taps);
        before_gain[sc] = sum_re[ROW_XX] * sum_re[ROW_XX] + sum_im[ROW_XX] * sum_im[ROW_XX];
      end

      // strong leakage against a tiny step
      write(ADDR_ADAPT_STEP, 32'h6FF);
      commit(8'h0);
      clocks(6000);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_row_sums(sc, sum_re, sum_im, taps);
        gain = sum_re[ROW_XX] * sum_re[ROW_XX] + sum_im[ROW_XX] * sum_im[ROW_XX];
        env.note($sformatf("sc %0d: row XX gain %0.3f without and %0.3f with leakage", sc, before_gain[sc], gain));
        if (gain > 0.5 * before_gain[sc]) env.error($sformatf("sc %0d: leakage did not shrink the taps", sc));
      end

      // The taps are near zero now and a zero equalizer output drives the frequency loop away,
      // so the datapath restarts from the programmed taps with the reset steps.
      write(reg_addr_of("ADAPT_STEP"), reset_of("ADAPT_STEP"));
      restart_datapath(4);
      clocks(words / 2 - 3200);
      start_score();
      run_scored(3000);
      check_ber("reset leakage", 1e-2);
      check_separation("reset leakage", 0.5, 0.0, 0.05);
      clocks(words - env.word);
      check_state();
    endtask
  endclass

  // commits against converged coefficients
  class t_coef_load_adapt extends mh_adapt_test;
    function new(mh_env env);
      super.new(env, "t_coef_load_adapt");
    endfunction

    function int tap_distance(bit [31:0] a, bit [31:0] b);
      int re = sext(a & 32'hFFF, COEF_W) - sext(b & 32'hFFF, COEF_W);
      int im = sext((a >> 16) & 32'hFFF, COEF_W) - sext((b >> 16) & 32'hFFF, COEF_W);
      return (re < 0 ? -re : re) + (im < 0 ? -im : im);
    endfunction

    task body();
      real sum_re[NUM_ROWS];
      real sum_im[NUM_ROWS];
      bit [31:0] converged[8][NUM_COEF];
      bit [31:0] taps[NUM_COEF];
      real ber_before[8];
      int loaded = env.num_sc - 1;
      int distance;
      int worst;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("freq_offset_hz", 25e6);
      mh_chan_set("pol_theta", 0.7);
      mh_chan_set("pol_phi", 0.35);
      mh_chan_set("pol_rate", 1e-6);
      mh_chan_set("snr_db", 18.0);
      power_up();
      program_channel_taps();
      release_datapath();
      env.clear_lock_tracking();
      poll_for_lock(2000);
      set_all_modes(int'(MODE_DD));
      commit(8'h0);
      clocks(words / 2 - 3000 - env.word);
      start_score();
      run_scored(2500);
      for (int sc = 0; sc < env.num_sc; sc++) ber_before[sc] = bit_error_rate(sc);
      check_ber("converged", 1e-2);

      // an unrelated change committed while the shadow still holds the programmed taps
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_row_sums(sc, sum_re, sum_im, taps);
        converged[sc] = taps;
      end
      set_mode(0, int'(MODE_DD), 'h28);
      commit(8'h0);
      clocks(20);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_row_sums(sc, sum_re, sum_im, taps);
        distance = 0;
        foreach (taps[c]) distance += tap_distance(taps[c], converged[sc][c]);
        env.note($sformatf("sc %0d: taps moved by %0d LSB in all over an unrelated commit", sc, distance));
        if (distance > 8 * NUM_COEF)
          env.error($sformatf("sc %0d: taps moved by %0d LSB in all over an unrelated commit", sc, distance));
      end
      start_score();
      run_scored(2500);
      for (int sc = 0; sc < env.num_sc; sc++)
        if (bit_error_rate(sc) > 2.0 * ber_before[sc] + 1e-3)
          env.error($sformatf("sc %0d: BER %0.2e after an unrelated commit, %0.2e before", sc, bit_error_rate(sc),
                              ber_before[sc]));

      // one load bit reloads the programmed taps on that subcarrier only
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_row_sums(sc, sum_re, sum_im, taps);
        converged[sc] = taps;
      end
      commit(8'(1 << loaded));
      clocks(2);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_row_sums(sc, sum_re, sum_im, taps);
        distance = 0;
        worst = 0;
        for (int c = 0; c < NUM_COEF; c++) begin
          int step = tap_distance(taps[c], sc == loaded ? env.regs.tap(sc, c / NUM_TAPS, c % NUM_TAPS) : converged[sc][c]);
          distance += step;
          if (step > worst) worst = step;
        end
        env.note($sformatf("sc %0d: %0d LSB in all and %0d at most from the %s after the load commit", sc, distance,
                           worst, sc == loaded ? "programmed taps" : "converged taps"));
        if (sc == loaded ? worst > 24 : distance > 8 * NUM_COEF)
          env.error($sformatf("sc %0d: taps %0d LSB from the %s after a load of sc %0d", sc, distance,
                              sc == loaded ? "programmed taps" : "converged taps", loaded));
      end
      clocks(words - env.word);
      check_state();
    endtask
  endclass

  // each reset alone in mid-traffic with adaptation running
  class t_resets_adapt extends mh_adapt_test;
    function new(mh_env env);
      super.new(env, "t_resets_adapt");
    endfunction

    task body();
      mh_apb_item item;
      int commits;
      int release_word;
      real theta = 0.8;
      real phi = 0.2;
      int forced = env.num_sc > 1 ? 1 : 0;
      int threshold = int'(reset_of("DEGEN_CFG") & 32'hFFF);
      int reseeds_before[NUM_SC_MAX];
      int count;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("freq_offset_hz", 15e6);
      mh_chan_set("pol_theta", theta);
      mh_chan_set("pol_phi", phi);
      mh_chan_set("snr_db", 18.0);
      min_compared = longint'(words) * NUM_LANES * NUM_POL * env.num_sc * 7 / 10;
      power_up();
      set_all_modes(int'(MODE_AUTO));
      release_datapath();
      clocks(4000);

      // datapath reset alone, a tap read with its access phase in the first clock after it
      env.rst_n_ctl = 0;
      clocks(6);
      item = post(0, mh_hdr_coef_adapt_addr(0, ROW_XX, CENTER_TAP));
      clocks(1);
      env.rst_n_ctl = 1;
      finish_item(item);
      if (item.done_word != 0) env.error($sformatf("read after rst_n completed in word %0d", item.done_word));
      if (item.rdata != identity_tap(ROW_XX, CENTER_TAP))
        env.error($sformatf("adapted tap 0x%08x in word 0 after rst_n, expected the programmed identity", item.rdata));
      item = post(0, mh_hdr_sc_state_addr(0));
      finish_item(item);
      clocks(4000);

      // degenerate taps loaded on one subcarrier just before presetn, which leaves it degenerate after presetn
      for (int sc = 0; sc < env.num_sc; sc++) read_reseeds(sc, reseeds_before[sc]);
      write_degenerate_taps(forced);
      commit(8'(1 << forced));
      clocks(4);
      if (!degenerate_taps(forced, env.word - 2, threshold))
        env.error($sformatf("sc %0d: loaded taps not degenerate", forced));

      // register port reset alone, adaptation keeps running on the active configuration
      commits = env.commits_taken;
      env.presetn_ctl = 0;
      clocks(5);
      item = post(0, mh_hdr_coef_adapt_addr(0, ROW_YY, CENTER_TAP));
      clocks(2);
      env.presetn_ctl = 1;
      release_word = env.word + 1;
      finish_item(item);
      if (item.done_word != release_word)
        env.error($sformatf("read held over presetn completed in word %0d, first word after it %0d", item.done_word,
                            release_word));
      item = post(0, reg_addr_of("ADAPT_STEP"));
      finish_item(item);
      if (item.rdata != reset_of("ADAPT_STEP"))
        env.error($sformatf("ADAPT_STEP 0x%08x after presetn, reset value 0x%08x", item.rdata, reset_of("ADAPT_STEP")));
      watch_degenerate(3000, threshold);
      if (env.commits_taken != commits) env.error("a commit was taken around presetn");
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_reseeds(sc, count);
        env.note($sformatf("after presetn: sc %0d %0d re-seeds, degenerate in DD-LMS %0s", sc,
                           count - reseeds_before[sc], degenerate_seen[sc] ? "seen" : "never seen"));
        if ((sc == forced || degenerate_seen[sc]) && count == reseeds_before[sc])
          env.error($sformatf("sc %0d: degenerate after presetn and never re-seeded", sc));
      end
      check_separation("after presetn", theta, phi, 0.05);
      check_mode("after presetn", int'(MODE_DD));

      // the reprogrammed steps committed, adaptation continues
      commit(8'h0);
      clocks(words - env.word);
      check_state();
    endtask
  endclass

  class t_resets_degenerate extends mh_adapt_test;
    localparam int MODEL_BEHIND = 2;
    localparam int RESEED_WAIT_CLOCKS = 48;
    localparam int ALIGN_CLOCKS = 32;
    localparam int CMA_CLOCKS = 2000;
    localparam int STATE_MAX = (1 << 19) - 1;

    int forced;
    int state_re[int];
    int state_im[int];
    int reseeds_model[int];
    int restores[$];

    function new(mh_env env);
      super.new(env, "t_resets_degenerate");
    endfunction

    function int saturate(int value);
      return value > STATE_MAX ? STATE_MAX : value < -STATE_MAX - 1 ? -STATE_MAX - 1 : value;
    endfunction

    function int key(int t, int row, int tap);
      return (t * NUM_ROWS + row) * NUM_TAPS + tap;
    endfunction

    // model state of the degenerate subcarrier after every clock
    task record();
      int t;
      forever begin
        @(negedge env.vif.clk);
        #0.75;
        t = env.word - MODEL_BEHIND;
        if (t < 2) continue;
        for (int row = 0; row < NUM_ROWS; row++)
          for (int tap = 0; tap < NUM_TAPS; tap++) begin
            state_re[key(t, row, tap)] = mh_adapt_probe("adapt_state_re", t - 1, forced, row, tap);
            state_im[key(t, row, tap)] = mh_adapt_probe("adapt_state_im", t - 1, forced, row, tap);
          end
        reseeds_model[t] = mh_adapt_probe("adapt_reseeds", t - 1, forced, 0, 0);
        if (mh_adapt_restore(t, forced) > 0) restores.push_back(t);
      end
    endtask

    function bit rows_equal(int first, int second, int row_first, int row_last);
      for (int row = row_first; row <= row_last; row++)
        for (int tap = 0; tap < NUM_TAPS; tap++)
          if (state_re[key(first, row, tap)] != state_re[key(second, row, tap)] ||
              state_im[key(first, row, tap)] != state_im[key(second, row, tap)])
            return 0;
      return 1;
    endfunction

    // the angle whose derotation turns rows YX and YY of clock t - 1 into those of clock t, or -1
    function int derotation_angle(int t);
      int c;
      int s;
      longint re;
      longint im;
      bit fits;
      for (int alpha = 0; alpha < 4096; alpha++) begin
        mh_model_phasor(alpha, c, s);
        fits = 1;
        for (int row = ROW_YX; row <= ROW_YY && fits; row++)
          for (int tap = 0; tap < NUM_TAPS && fits; tap++) begin
            re = longint'(state_re[key(t - 1, row, tap)]);
            im = longint'(state_im[key(t - 1, row, tap)]);
            if (state_re[key(t, row, tap)] != saturate(int'((re * c + im * s + 512) >>> 10)) ||
                state_im[key(t, row, tap)] != saturate(int'((im * c - re * s + 512) >>> 10)))
              fits = 0;
          end
        if (fits) return alpha;
      end
      return -1;
    endfunction

    // the frozen taps must hold from the clock after the last update of a word before the commit
    task check_frozen(int first, int last);
      for (int t = first + 1; t <= last; t++) begin
        if (!rows_equal(t, first, ROW_XX, ROW_YY)) begin
          env.error($sformatf("sc %0d: frozen taps changed in clock %0d, held from clock %0d expected", forced, t,
                              first));
          return;
        end
        if (reseeds_model[t] != reseeds_model[first]) begin
          env.error($sformatf("sc %0d: frozen and re-seeded in clock %0d", forced, t - 1));
          return;
        end
      end
      env.note($sformatf("sc %0d: frozen taps held in clocks %0d to %0d", forced, first, last));
    endtask

    // re-seed at the first boundary in configured CMA, the wait and the alignment after it
    task check_cma_reseed(int commit_word);
      int boundary = commit_word + ADAPT_INTERVAL_WORDS - 1;
      int align_start = boundary + RESEED_WAIT_CLOCKS;
      int align_end = align_start + ALIGN_CLOCKS;
      int first = -1;
      int alpha;
      int expected_re;
      int expected_im;
      int mirror;
      bit moved_in_wait = 0;
      bit moved_after = 0;
      int expected_restores[$];
      int seen_restores[$];
      for (int t = commit_word + 1; t <= align_end + ADAPT_INTERVAL_WORDS; t++)
        if (first < 0 && reseeds_model[t] != reseeds_model[t - 1]) first = t - 1;
      env.note($sformatf("sc %0d: CMA committed on word %0d, re-seed at boundary %0d", forced, commit_word, first));
      if (first != boundary) begin
        env.error($sformatf("sc %0d: re-seed in configured CMA at boundary %0d, expected %0d", forced, first, boundary));
        return;
      end
      if (reseeds_model[boundary + 1] != reseeds_model[boundary] + 1)
        env.error($sformatf("sc %0d: re-seed counter %0d after the re-seed, %0d before", forced,
                            reseeds_model[boundary + 1], reseeds_model[boundary]));

      // second row from the first
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        mirror = NUM_TAPS - 1 - tap;
        expected_re = saturate(-state_re[key(boundary - 1, ROW_XY, mirror)]);
        expected_im = saturate(state_im[key(boundary - 1, ROW_XY, mirror)]);
        if (state_re[key(boundary, ROW_YX, tap)] != expected_re || state_im[key(boundary, ROW_YX, tap)] != expected_im)
          env.error($sformatf("sc %0d: row YX tap %0d re-seeded to %0d %0d, expected %0d %0d", forced, tap,
                              state_re[key(boundary, ROW_YX, tap)], state_im[key(boundary, ROW_YX, tap)], expected_re,
                              expected_im));
        expected_re = saturate(state_re[key(boundary - 1, ROW_XX, mirror)]);
        expected_im = saturate(-state_im[key(boundary - 1, ROW_XX, mirror)]);
        if (state_re[key(boundary, ROW_YY, tap)] != expected_re || state_im[key(boundary, ROW_YY, tap)] != expected_im)
          env.error($sformatf("sc %0d: row YY tap %0d re-seeded to %0d %0d, expected %0d %0d", forced, tap,
                              state_re[key(boundary, ROW_YY, tap)], state_im[key(boundary, ROW_YY, tap)], expected_re,
                              expected_im));
      end

      // CMA adapts in the wait, holds through the alignment, derotates at its end and adapts again
      for (int t = boundary + 1; t <= align_start; t++) moved_in_wait |= !rows_equal(t, t - 1, ROW_YX, ROW_YY);
      if (!moved_in_wait) env.error($sformatf("sc %0d: rows YX and YY held in the wait after the re-seed", forced));
      for (int t = align_start + 1; t < align_end; t++)
        if (!rows_equal(t, t - 1, ROW_YX, ROW_YY)) begin
          env.error($sformatf("sc %0d: rows YX and YY changed in clock %0d of the alignment", forced, t));
          break;
        end
      alpha = rows_equal(align_end, align_end - 1, ROW_YX, ROW_YY) ? -1 : derotation_angle(align_end);
      if (alpha < 0)
        env.error($sformatf("sc %0d: rows YX and YY not derotated at the end of clock %0d", forced, align_end));
      else
        env.note($sformatf("sc %0d: rows YX and YY held in clocks %0d to %0d and derotated by %0d at its end",
                           forced, align_start + 1, align_end, alpha));
      for (int t = align_end + 1; t <= align_end + ADAPT_INTERVAL_WORDS; t++)
        moved_after |= !rows_equal(t, t - 1, ROW_YX, ROW_YY);
      if (!moved_after) env.error($sformatf("sc %0d: rows YX and YY held after the alignment", forced));

      // restores of the re-seed and of the alignment only
      expected_restores = '{boundary + 1, align_end + 1};
      foreach (restores[k])
        if (restores[k] > commit_word && restores[k] <= align_end + ADAPT_INTERVAL_WORDS) seen_restores.push_back(restores[k]);
      if (seen_restores != expected_restores)
        env.error($sformatf("sc %0d: %0d restores after the commit of CMA, expected in clocks %0d and %0d", forced,
                            seen_restores.size(), boundary + 1, align_end + 1));
    endtask

    task body();
      int commits;
      real theta = 0.8;
      real phi = 0.2;
      int threshold = int'(reset_of("DEGEN_CFG") & 32'hFFF);
      int reseeds_before[NUM_SC_MAX];
      int count;
      int load_word;
      int cma_word;
      bit [31:0] before_taps[NUM_COEF];
      bit [31:0] after_taps[NUM_COEF];
      real sum_re[NUM_ROWS];
      real sum_im[NUM_ROWS];
      forced = env.num_sc > 1 ? 1 : 0;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("freq_offset_hz", 15e6);
      mh_chan_set("pol_theta", theta);
      mh_chan_set("pol_phi", phi);
      mh_chan_set("snr_db", 18.0);
      power_up();
      set_all_modes(int'(MODE_AUTO));
      release_datapath();
      fork
        record();
      join_none
      clocks(4000);

      // a converged degenerate solution loaded and frozen on one subcarrier
      for (int sc = 0; sc < env.num_sc; sc++) read_reseeds(sc, reseeds_before[sc]);
      write_degenerate_channel_taps(forced);
      set_mode(forced, int'(MODE_FROZEN));
      commit(8'(1 << forced));
      load_word = env.last_commit_word;
      clocks(4);
      if (!degenerate_taps(forced, env.word - 2, threshold))
        env.error($sformatf("sc %0d: loaded taps not degenerate", forced));
      clocks(2 * ADAPT_INTERVAL_WORDS);
      read_row_sums(forced, sum_re, sum_im, before_taps);

      // register port reset alone
      commits = env.commits_taken;
      env.presetn_ctl = 0;
      clocks(7);
      env.presetn_ctl = 1;
      clocks(2 * SUPERFRAME_CLOCKS);
      if (env.commits_taken != commits) env.error("a commit was taken around presetn");
      if (!degenerate_taps(forced, env.word - 2, threshold))
        env.error($sformatf("sc %0d: taps no longer degenerate after presetn", forced));
      read_row_sums(forced, sum_re, sum_im, after_taps);
      foreach (after_taps[c])
        if (after_taps[c] != before_taps[c])
          env.error($sformatf("sc %0d: adapted tap %0d read 0x%08x after presetn, 0x%08x before", forced, c,
                              after_taps[c], before_taps[c]));
      read_reseeds(forced, count);
      if (count != reseeds_before[forced])
        env.error($sformatf("sc %0d: frozen and degenerate, %0d re-seeds across presetn", forced,
                            count - reseeds_before[forced]));

      // the modes that presetn reset programmed again, with the degenerate subcarrier in CMA
      set_all_modes(int'(MODE_AUTO));
      set_mode(forced, int'(MODE_CMA));
      commit(8'h0);
      cma_word = env.last_commit_word;
      clocks(CMA_CLOCKS);
      check_frozen(load_word + 2, cma_word);
      check_cma_reseed(cma_word);
      read_reseeds(forced, count);
      env.note($sformatf("sc %0d: %0d re-seeds in %0d clocks of CMA", forced, count - reseeds_before[forced], CMA_CLOCKS));
      if (count != reseeds_before[forced] + 1)
        env.error($sformatf("sc %0d: %0d re-seeds in CMA, one expected", forced, count - reseeds_before[forced]));
      for (int sc = 0; sc < env.num_sc; sc++) read_reseeds(sc, reseeds_before[sc]);

      // DD-LMS from the re-seeded rows, which starts no alignment
      set_mode(forced, int'(MODE_DD));
      commit(8'h0);
      watch_degenerate(3000, threshold);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_reseeds(sc, count);
        env.note($sformatf("in DD-LMS: sc %0d %0d re-seeds, degenerate in DD-LMS %0s", sc, count - reseeds_before[sc],
                           degenerate_seen[sc] ? "seen" : "never seen"));
        if (degenerate_seen[sc] && count == reseeds_before[sc])
          env.error($sformatf("sc %0d: degenerate in DD-LMS and never re-seeded", sc));
      end
      check_separation("in DD-LMS", theta, phi, 0.05);
      check_mode("in DD-LMS", int'(MODE_DD));
      clocks(words - env.word);
      check_state();
    endtask
  endclass

  // adaptation loop delay measured on the coefficient update after one valid word
  class t_adapt_delay extends mh_adapt_test;
    function new(mh_env env);
      super.new(env, "t_adapt_delay");
    endfunction

    task body();
      int probe_word;
      int update_clock[8];
      int delay;
      mh_chan_set("snr_db", 20.0);
      mh_chan_set("pol_theta", 0.4);
      power_up();
      set_all_modes(int'(MODE_CMA));
      write(reg_addr_of("ADAPT_STEP"), 32'h097);
      env.source.silent = '1;
      release_datapath();
      repeat (500) begin
        clocks(1);
        if (probe_update != '0) env.error($sformatf("coefficient update 0x%0h without valid input", probe_update));
      end

      for (int trial = 0; trial < 3; trial++) begin
        env.source.probe = all_sc();
        clocks(1);
        probe_word = env.word;
        update_clock = '{default: -1};
        repeat (2 * LAT_TOTAL) begin
          clocks(1);
          for (int sc = 0; sc < env.num_sc; sc++) begin
            if (!probe_update[sc]) continue;
            if (update_clock[sc] >= 0) env.error($sformatf("sc %0d: second update in clock %0d for one valid word", sc, env.word));
            else update_clock[sc] = env.word;
          end
        end
        for (int sc = 0; sc < env.num_sc; sc++) begin
          if (update_clock[sc] < 0) begin
            env.error($sformatf("sc %0d: no coefficient update after the valid word %0d", sc, probe_word));
            continue;
          end

          // the update in clock c is loaded at the edge that ends c
          delay = update_clock[sc] + 1 - probe_word;
          if (sc == 0) env.note($sformatf("word %0d: adaptation loop delay %0d clocks", probe_word, delay));
          if (delay != mh_adapt_loop_delay())
            env.error($sformatf("sc %0d: adaptation loop delay %0d clocks, specified %0d", sc, delay, mh_adapt_loop_delay()));
          if (delay > 24) env.error($sformatf("sc %0d: adaptation loop delay %0d clocks above the limit of 24", sc, delay));
        end
        clocks(100);
      end
      env.source.silent = '0;
      clocks(words - env.word);
      check_state();
    endtask
  endclass

  // the preferred reference acquires after the others, then a load on it while it is the reference
  class t_reference_late extends mh_adapt_test;
    int preferred;
    int seen_away;
    int seen_zero_weight;
    int first_anchor;

    function new(mh_env env);
      super.new(env, "t_reference_late");
    endfunction

    // One look at the reference state. The model checks every read to the clock, so only the
    // order of events is judged here, because handovers and weights follow with their own delays.
    task look();
      bit [31:0] status;
      bit [31:0] state;
      bit [31:0] weight;
      int reference;
      read_value(reg_addr_of("STATUS"), status);
      read_value(mh_hdr_sc_state_addr(preferred), state);
      read_value(mh_hdr_sc_weight_addr(preferred), weight);
      reference = int'(status[6:4]);
      if (reference != preferred) seen_away++;
      if (weight == 0) seen_zero_weight++;
      if (!state[2] && reference == preferred && state[8] && first_anchor < 0) first_anchor = env.word;
    endtask

    task watch(int count);
      int start = env.word;
      while (env.word - start < count) begin
        look();
        clocks(24);
      end
    endtask

    task body();
      real theta = 0.6;
      real phi = 3.14159265 / 8.0;
      int coef_re[NUM_COEF];
      int coef_im[NUM_COEF];
      preferred = env.num_sc - 1;
      first_anchor = -1;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("freq_offset_hz", 20e6);
      mh_chan_set("pol_theta", theta);
      mh_chan_set("pol_phi", phi);
      mh_chan_set("snr_db", 18.0);
      power_up();

      // the others run DD-LMS from the channel taps, the preferred one starts from identity
      for (int sc = 0; sc < env.num_sc; sc++) begin
        if (sc == preferred) continue;
        mh_chan_taps(sc, coef_re, coef_im);
        write_taps(sc, coef_re, coef_im);
        set_mode(sc, int'(MODE_DD));
      end
      set_mode(preferred, int'(MODE_AUTO));
      write(reg_addr_of("REF_CFG"), preferred);
      release_datapath();
      watch(7000);
      if (first_anchor < 0) env.error($sformatf("sc %0d never became the reference after acquiring", preferred));
      else env.note($sformatf("sc %0d anchors the phase from word %0d", preferred, first_anchor));

      // a load on the running reference sends it back through CMA and restore
      seen_away = 0;
      seen_zero_weight = 0;
      first_anchor = -1;
      commit(8'(1 << preferred));
      watch(7000);
      env.note($sformatf("after the load: %0d looks away from sc %0d, %0d with weight zero", seen_away, preferred,
                         seen_zero_weight));
      // a lone subcarrier has no other to hand the reference to, so the reference number holds
      if (env.num_sc == 1 && seen_away != 0)
        env.error($sformatf("the reference left the only subcarrier in %0d looks", seen_away));
      if (env.num_sc > 1 && seen_away == 0)
        env.error($sformatf("sc %0d stayed the reference across its coefficient load", preferred));
      if (seen_zero_weight == 0) env.error($sformatf("sc %0d kept weight across its coefficient load", preferred));
      if (first_anchor < 0) env.error($sformatf("sc %0d did not return as the reference after its load", preferred));
      clocks(words - env.word);
      check_state();
    endtask
  endclass

  // A degenerate load in automatic mode is re-seeded in the CMA phase, and the automatic change to
  // DD-LMS that follows inside the wait must not start the row alignment before the wait ends.
  // Every subcarrier in configured CMA at +100 MHz, one of them loaded degenerate at the datapath reset, so
  // that it is re-seeded long before the frequency loop locks. The alignment must wait for lock at two
  // boundaries in a row, and the rows it leaves must stay aligned under the later DD-LMS.
  class t_reseed_unlocked extends mh_adapt_test;
    localparam int VICTIM = 1;
    localparam int MODEL_BEHIND = 2;
    localparam int LOCK_BEHIND = 18;
    localparam int RESEED_WAIT_CLOCKS = 48;
    localparam int ALIGN_CLOCKS = 32;
    localparam int FOLLOW_WORDS = 9000;
    localparam int DD_SETTLE_WORDS = 2000;
    localparam real THETA = 0.6;
    localparam real PHI = 0.3;
    localparam real LOAD_TURN = 0.3;
    localparam real PHASE_LIMIT = 10.0;
    localparam real BER_LIMIT = 1e-2;
    localparam real BER_RATIO = 4.0;

    function new(mh_env env);
      super.new(env, "t_reseed_unlocked");
      min_sc = 2;
    endfunction

    function string list_text(int values[$]);
      string text = "";
      foreach (values[k]) text = {text, $sformatf(" %0d", values[k])};
      return text;
    endfunction

    // the model's victim from the datapath reset to the end of the alignment that follows its re-seed
    task follow_reseed();
      int boundary = -1;
      int start = -1;
      int first_lock = -1;
      int restores[$];
      int expected[$];
      bit moved[int];
      bit locked[int];
      bit adapted = 0;
      int t;
      while (env.word < FOLLOW_WORDS) begin
        watch(1);
        t = env.word - MODEL_BEHIND;
        if (t < 2) continue;
        if (boundary < 0 && mh_adapt_probe("adapt_reseeds", t - 1, VICTIM, 0, 0) != 0) boundary = t - 1;
        if (mh_adapt_restore(t, VICTIM) > 0) restores.push_back(t);
        moved[t] = rows_moved(VICTIM, t);
        if (t % ADAPT_INTERVAL_WORDS != ADAPT_INTERVAL_WORDS - 1) continue;

        // wait end as the lock flags of the boundaries give it
        locked[t] = mh_model_probe("locked", t - LOCK_BEHIND, 0, 0, 0) != 0;
        if (first_lock < 0 && locked[t]) first_lock = t;
        if (start < 0 && boundary >= 0 && t >= boundary + RESEED_WAIT_CLOCKS && locked[t] &&
            locked.exists(t - ADAPT_INTERVAL_WORDS) && locked[t - ADAPT_INTERVAL_WORDS])
          start = t;
        if (start >= 0 && t > start + ALIGN_CLOCKS) break;
      end
      env.note($sformatf("re-seed boundary %0d, first boundary in lock %0d, alignment from %0d, restores in%s", boundary,
                         first_lock, start, list_text(restores)));
      if (boundary < 0) begin
        env.error($sformatf("sc %0d never re-seeded from the degenerate load", VICTIM));
        return;
      end
      if (start < 0) begin
        env.error($sformatf("no two boundaries in lock after the re-seed at %0d by word %0d", boundary, FOLLOW_WORDS));
        return;
      end
      if (start == boundary + RESEED_WAIT_CLOCKS)
        env.error($sformatf("locked at boundary %0d already, the case needs the loop unlocked there",
                            boundary + RESEED_WAIT_CLOCKS));

      // only the re-seed and the derotation restore, and that one at the end of the alignment
      foreach (restores[k])
        if (restores[k] > boundary) expected.push_back(restores[k]);
      if (expected != '{boundary + 1, start + ALIGN_CLOCKS + 1})
        env.error($sformatf("restores after the re-seed in%s, expected in %0d %0d", list_text(expected), boundary + 1,
                            start + ALIGN_CLOCKS + 1));

      // CMA adapts rows YX and YY through the wait, then the alignment holds and derotates them
      for (t = boundary + RESEED_WAIT_CLOCKS + 1; t <= start; t++) adapted |= moved[t];
      if (!adapted)
        env.error($sformatf("rows YX and YY held in clocks %0d to %0d of the wait", boundary + RESEED_WAIT_CLOCKS + 1,
                            start));
      for (t = start + 1; t < start + ALIGN_CLOCKS; t++)
        if (moved[t]) begin
          env.error($sformatf("rows YX and YY changed in clock %0d of the alignment", t));
          break;
        end
      if (!moved[start + ALIGN_CLOCKS])
        env.error($sformatf("rows YX and YY not derotated at the end of clock %0d", start + ALIGN_CLOCKS));
    endtask

    task body();
      real ber[NUM_SC_MAX];
      real others = 0.0;
      int reseeds;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("freq_offset_hz", 100e6);
      mh_chan_set("pol_theta", THETA);
      mh_chan_set("pol_phi", PHI);
      mh_chan_set("snr_db", 18.0);
      power_up();
      program_channel_taps();
      write_turned_degenerate_taps(VICTIM, LOAD_TURN);
      set_all_modes(int'(MODE_CMA));
      release_datapath();
      follow_reseed();
      watch_to(SETTLE_WORDS);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        read_reseeds(sc, reseeds);
        if ((sc == VICTIM) != (reseeds != 0)) env.error($sformatf("sc %0d: %0d re-seeds in CMA", sc, reseeds));
      end

      // Configured CMA leaves the phase of each output free, so decisions are judged only under DD-LMS,
      // which starts no alignment when committed.
      set_all_modes(int'(MODE_DD));
      commit(8'h0);
      watch(DD_SETTLE_WORDS);
      env.symbols.active = 1;
      env.symbols.start_word = env.word;
      start_score();
      run_scored(words - env.word - 200);
      check_ber("in DD-LMS", BER_LIMIT);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        ber[sc] = bit_error_rate(sc);
        if (sc != VICTIM) others += ber[sc] / (env.num_sc - 1);
      end
      if (ber[VICTIM] > BER_RATIO * others + 1e-4)
        env.error($sformatf("sc %0d BER %0.2e against %0.2e on the others", VICTIM, ber[VICTIM], others));
      check_separation("in DD-LMS", THETA, PHI, 0.05);
      for (int sc = 0; sc < env.num_sc; sc++) check_row_phase("in DD-LMS", sc, THETA, PHI, PHASE_LIMIT);
      clocks(words - env.word);
      check_state();
    endtask
  endclass

  class t_reseed_wait extends mh_adapt_test;
    localparam int VICTIM = 2;
    localparam int WATCH_CLOCKS = 160;
    localparam int RESEED_WAIT_CLOCKS = 48;
    localparam int ALIGN_CLOCKS = 32;
    localparam int MODEL_BEHIND = 2;
    localparam int INTERVALS[5] = '{1, 0, 2, 0, 1};
    localparam bit DROP[5] = '{1, 1, 1, 0, 0};
    localparam int RESTORE_CLEAR_CLOCKS = 32;
    localparam int BOUNDARY_BEHIND = 40;
    localparam int DECISION_CLOCK = 31;
    localparam int CANCEL_LEADS[2] = '{49, 17};
    localparam int LATE_INTERVALS = 7;
    localparam int LATE_THRESHOLD = 'h1000;
    localparam real LOAD_TURN = 0.3;
    localparam real THETA = 0.6;
    localparam real PHI = 0.3;
    localparam real PHASE_LIMIT = 10.0;

    function new(mh_env env);
      super.new(env, "t_reseed_wait");
      min_sc = 3;
    endfunction

    // The offset must hold from the re-seed until the first decision that can clear the request of
    // the alignment's restore. The decisions are taken from the model's boundary words. A decision
    // up to clock B still moves the offset up to B + 2, so the hold is compared from B + 3.
    task watch_offset(string label, int boundary);
      int pulse = boundary + RESEED_WAIT_CLOCKS + ALIGN_CLOCKS + 1;
      int earliest = pulse + RESTORE_CLEAR_CLOCKS;
      int first = boundary + 3;
      int decision = -1;
      int seen[int];
      int word;
      forever begin
        @(negedge env.vif.clk);
        #0.75;
        word = env.word;
        if (word >= first) seen[word] = int'(env.vif.offset[VICTIM]);
        if (decision < 0 && word - BOUNDARY_BEHIND + DECISION_CLOCK >= earliest &&
            mh_model_probe("boundary", word - BOUNDARY_BEHIND, 0, 0, 0) != 0)
          decision = word - BOUNDARY_BEHIND + DECISION_CLOCK;
        if (decision >= 0 && word >= decision + 5) break;
        if (word > earliest + 4 * ADAPT_INTERVAL_WORDS) begin
          env.error($sformatf("%s: no decision of mh_wavg after clock %0d", label, earliest));
          return;
        end
      end
      for (int t = first + 1; t <= decision + 5; t++)
        if (!seen.exists(t) || seen[t] != seen[first]) begin
          env.error($sformatf("%s: offset of sc %0d moved from %0d in clock %0d, held until clock %0d expected",
                              label, VICTIM, seen[first], t, decision + 5));
          return;
        end
      env.note($sformatf("%s: offset %0d held in clocks %0d to %0d", label, seen[first], first, decision + 5));
    endtask

    function string list_text(int values[$]);
      string text = "";
      foreach (values[k]) text = {text, $sformatf(" %0d", values[k])};
      return text;
    endfunction

    // With a word dropped the change to DD-LMS falls inside the wait, without it at the re-seed itself.
    task run_case(int intervals, bit drop);
      int commit_word;
      int boundary;
      int switch_boundary = -1;
      int align_start;
      int reseeds_before;
      int reseeds_after;
      int restores[$];
      int expected[$];
      bit moved[int];
      bit acquiring[int];
      bit updated = 0;
      int t;
      string label;
      label = drop ? $sformatf("CMA_INTERVALS %0d, one word dropped", intervals) : $sformatf("CMA_INTERVALS %0d", intervals);
      write(reg_addr_of("CMA_SWITCH"), (intervals << 16) | (reset_of("CMA_SWITCH") & 32'hFFFF));
      write_degenerate_channel_taps(VICTIM);
      read_reseeds(VICTIM, reseeds_before);
      wait_superframe_clock(SUPERFRAME_CLOCKS / 2);
      commit_word = env.word + SUPERFRAME_CLOCKS / 2;
      boundary = commit_word + ADAPT_INTERVAL_WORDS - 1;
      align_start = boundary + RESEED_WAIT_CLOCKS;

      // one invalid word keeps the interval that ends at the re-seed from being good
      if (drop) begin
        mh_chan_schedule(VICTIM, "valid", commit_word + 2, 0.0);
        mh_chan_schedule(VICTIM, "valid", commit_word + 3, 1.0);
      end
      request_commit(8'(1 << VICTIM));
      fork
        watch_offset(label, boundary);
      join_none
      while (env.word < align_start + ALIGN_CLOCKS + WATCH_CLOCKS / 4 + MODEL_BEHIND) begin
        clocks(1);
        t = env.word - MODEL_BEHIND;
        if (t <= commit_word) continue;
        if (mh_adapt_restore(t, VICTIM) > 0) restores.push_back(t);
        moved[t] = rows_moved(VICTIM, t);
        acquiring[t] = mh_adapt_probe("adapt_acquiring", t - 1, VICTIM, 0, 0) != 0;
        if (switch_boundary < 0 && t > commit_word + 2 && mh_adapt_probe("adapt_mode", t - 1, VICTIM, 0, 0) == int'(MODE_DD))
          switch_boundary = t - 1;
      end
      if (env.last_commit_word != commit_word)
        env.error($sformatf("%s: load committed on word %0d, planned for word %0d", label,
                            env.last_commit_word, commit_word));
      read_reseeds(VICTIM, reseeds_after);
      env.note($sformatf("%s: load on word %0d, re-seed boundary %0d, change to DD-LMS at %0d, restores in%s", label,
                         commit_word, boundary, switch_boundary, list_text(restores)));
      if (reseeds_after - reseeds_before != 1)
        env.error($sformatf("%s: %0d re-seeds after the degenerate load, one expected", label,
                            reseeds_after - reseeds_before));
      if (drop ? switch_boundary <= boundary || switch_boundary >= align_start : switch_boundary != boundary) begin
        env.error($sformatf("%s: change to DD-LMS at %0d, the case needs it %s %0d", label,
                            switch_boundary, drop ? "inside the wait after" : "at", boundary));
        return;
      end

      // load, re-seed, change to DD-LMS and the end of the one alignment
      expected = '{commit_word + 2, boundary + 1};
      if (drop) expected.push_back(switch_boundary + 1);
      expected.push_back(align_start + ALIGN_CLOCKS + 1);
      if (restores != expected)
        env.error($sformatf("%s: restores in%s, expected in%s", label, list_text(restores),
                            list_text(expected)));

      // rows YX and YY adapt after the change, are held through the alignment and derotated at its end
      for (t = switch_boundary + 1; t < align_start; t++) updated |= moved[t];
      if (!updated)
        env.error($sformatf("%s: rows YX and YY held from clock %0d", label, switch_boundary + 1));
      for (t = align_start + 1; t < align_start + ALIGN_CLOCKS; t++)
        if (moved[t]) begin
          env.error($sformatf("%s: rows YX and YY changed in clock %0d of the alignment", label, t));
          break;
        end
      if (!moved[align_start + ALIGN_CLOCKS])
        env.error($sformatf("%s: rows YX and YY not derotated at the end of clock %0d", label,
                            align_start + ALIGN_CLOCKS));

      // acquiring to mh_wavg from the re-seed to the alignment's restore, and DD-LMS after it
      for (t = boundary + 1; t < align_start + ALIGN_CLOCKS + WATCH_CLOCKS / 4; t++)
        if (acquiring[t] != (t <= align_start + ALIGN_CLOCKS + 1)) begin
          env.error($sformatf("%s: acquiring %0b in clock %0d, high in clocks %0d to %0d expected", label,
                              acquiring[t], t, boundary + 1, align_start + ALIGN_CLOCKS + 1));
          break;
        end
    endtask

    // The load is turned, so the alignment after the re-seed derotates by a clear angle. With seven good
    // intervals from the load the change to DD-LMS falls on B + 96, 16 clocks after that derotation, where
    // it must start no alignment of its own. One would measure words from before the derotation.
    task run_derotated_case();
      string label = "change to DD-LMS 16 clocks after the derotation";
      int commit_word;
      int boundary;
      int derotation;
      int switch_boundary = -1;
      int reseeds_before;
      int reseeds_after;
      int restores[$];
      int expected[$];
      bit moved[int];
      bit updated = 0;
      int t;
      // At 18 dB the dispersion of an interval is near the reset CMA_THRESHOLD, so the threshold is
      // raised to make every interval in lock good and to place the change exactly.
      write(reg_addr_of("CMA_SWITCH"), (LATE_INTERVALS << 16) | LATE_THRESHOLD);
      write_turned_degenerate_taps(VICTIM, LOAD_TURN);
      read_reseeds(VICTIM, reseeds_before);
      wait_superframe_clock(SUPERFRAME_CLOCKS / 2);
      commit_word = env.word + SUPERFRAME_CLOCKS / 2;
      boundary = commit_word + ADAPT_INTERVAL_WORDS - 1;
      derotation = boundary + RESEED_WAIT_CLOCKS + ALIGN_CLOCKS;
      request_commit(8'(1 << VICTIM));
      while (env.word < derotation + 3 * ALIGN_CLOCKS + MODEL_BEHIND) begin
        watch(1);
        t = env.word - MODEL_BEHIND;
        if (t <= commit_word) continue;
        if (mh_adapt_restore(t, VICTIM) > 0) restores.push_back(t);
        moved[t] = rows_moved(VICTIM, t);
        if (switch_boundary < 0 && t > commit_word + 2 &&
            mh_adapt_probe("adapt_mode", t - 1, VICTIM, 0, 0) == int'(MODE_DD))
          switch_boundary = t - 1;
      end
      if (env.last_commit_word != commit_word)
        env.error($sformatf("%s: load committed on word %0d, planned for word %0d", label, env.last_commit_word,
                            commit_word));
      read_reseeds(VICTIM, reseeds_after);
      env.note($sformatf("%s: load on word %0d, re-seed boundary %0d, change to DD-LMS at %0d, restores in%s", label,
                         commit_word, boundary, switch_boundary, list_text(restores)));
      if (reseeds_after - reseeds_before != 1)
        env.error($sformatf("%s: %0d re-seeds after the degenerate load, one expected", label,
                            reseeds_after - reseeds_before));
      if (switch_boundary != derotation + ADAPT_INTERVAL_WORDS) begin
        env.error($sformatf("%s: change to DD-LMS at %0d, the case needs it at %0d", label, switch_boundary,
                            derotation + ADAPT_INTERVAL_WORDS));
        return;
      end

      // load, re-seed, derotation and change, and no second derotation
      expected = '{commit_word + 2, boundary + 1, derotation + 1, switch_boundary + 1};
      if (restores != expected)
        env.error($sformatf("%s: restores in%s, expected in%s", label, list_text(restores), list_text(expected)));
      if (!moved[derotation])
        env.error($sformatf("%s: rows YX and YY not derotated at the end of clock %0d", label, derotation));
      for (t = switch_boundary + 1; t < switch_boundary + ALIGN_CLOCKS; t++) updated |= moved[t];
      if (!updated)
        env.error($sformatf("%s: rows YX and YY held in clocks %0d to %0d after the change", label, switch_boundary + 1,
                            switch_boundary + ALIGN_CLOCKS - 1));
      write(reg_addr_of("CMA_SWITCH"), reset_of("CMA_SWITCH"));
      watch(4 * SUPERFRAME_CLOCKS);
      check_row_phase(label, VICTIM, THETA, PHI, PHASE_LIMIT);
    endtask

    // model's view of the victim in every clock, recorded beside the commits of the cancel cases
    int record_restores[$];
    bit record_moved[int];
    bit record_acquiring[int];
    int record_reseeds[int];

    task record();
      int t;
      forever begin
        @(negedge env.vif.clk);
        #0.75;
        t = env.word - MODEL_BEHIND;
        if (t < 2) continue;
        if (mh_adapt_restore(t, VICTIM) > 0) record_restores.push_back(t);
        record_moved[t] = rows_moved(VICTIM, t);
        record_acquiring[t] = mh_adapt_probe("adapt_acquiring", t - 1, VICTIM, 0, 0) != 0;
        record_reseeds[t] = mh_adapt_probe("adapt_reseeds", t - 1, VICTIM, 0, 0);
      end
    endtask

    // A degenerate threshold near one makes the subcarrier degenerate again after every alignment,
    // so it is re-seeded every 96 clocks. This places a re-seed shortly before a superframe word,
    // where the commit of the new mode lands. The other subcarriers are frozen so that they are
    // not re-seeded.
    task run_cancel_case(int mode, int lead);
      string mode_name = mode == int'(MODE_FROZEN) ? "frozen" : "CMA";
      string label = $sformatf("%s committed %0d clocks after a re-seed", mode_name, lead);
      int chain_word;
      int boundary = -1;
      int cancel_word;
      int last_clock;
      int align_end;
      int reseeds_read;
      int expected_reseeds;
      int restores[$];
      int expected[$];
      int t;
      for (int sc = 0; sc < env.num_sc; sc++) set_mode(sc, sc == VICTIM ? int'(MODE_DD) : int'(MODE_FROZEN));
      write(reg_addr_of("DEGEN_CFG"), 32'hFFF);
      wait_superframe_clock(SUPERFRAME_CLOCKS / 2);
      chain_word = env.word + SUPERFRAME_CLOCKS / 2;
      request_commit(8'h0);
      while (env.word <= chain_word) clocks(1);
      set_mode(VICTIM, mode);

      // commit the new mode on the superframe word that follows a re-seed by the lead
      while (boundary < 0 && env.word < chain_word + 4 * SUPERFRAME_CLOCKS) begin
        clocks(1);
        t = env.word - MODEL_BEHIND;
        if (record_reseeds.exists(t - 2) && record_reseeds[t - 1] != record_reseeds[t - 2] &&
            (t - 2 + lead) % SUPERFRAME_CLOCKS == 0)
          boundary = t - 2;
      end
      if (boundary < 0) begin
        env.error($sformatf("%s: no re-seed %0d clocks before a superframe word", label, lead));
        return;
      end
      cancel_word = boundary + lead;
      align_end = boundary + RESEED_WAIT_CLOCKS + ALIGN_CLOCKS;
      last_clock = align_end + WATCH_CLOCKS / 4;
      request_commit(8'h0);
      while (env.word < last_clock + MODEL_BEHIND + 1) clocks(1);
      foreach (record_restores[k])
        if (record_restores[k] > boundary && record_restores[k] <= last_clock) restores.push_back(record_restores[k]);
      if (env.last_commit_word != cancel_word)
        env.error($sformatf("%s: mode committed on word %0d, planned for word %0d", label, env.last_commit_word,
                            cancel_word));
      env.note($sformatf("%s: re-seed boundary %0d, commit on word %0d, restores in%s", label, boundary,
                         cancel_word, list_text(restores)));

      // A frozen commit leaves only the re-seed's own restore and no further re-seed. A CMA commit leaves
      // the alignment running, and the taps, degenerate again at the threshold, are re-seeded at B + 96.
      if (mode == int'(MODE_FROZEN)) begin
        expected = '{boundary + 1};
        expected_reseeds = record_reseeds[boundary + 1];
      end else begin
        expected = '{boundary + 1, align_end + 1, align_end + ADAPT_INTERVAL_WORDS + 1};
        expected_reseeds = record_reseeds[boundary + 1] + 1;
      end
      if (restores != expected)
        env.error($sformatf("%s: restores in%s, expected in%s", label, list_text(restores), list_text(expected)));
      if (record_reseeds[last_clock] != expected_reseeds)
        env.error($sformatf("%s: %0d re-seeds in the model up to clock %0d, %0d after the re-seed, %0d expected", label,
                            record_reseeds[last_clock], last_clock, record_reseeds[boundary + 1], expected_reseeds));
      read_reseeds(VICTIM, reseeds_read);
      if (reseeds_read != (record_reseeds[last_clock] & 'hFFFF))
        env.error($sformatf("%s: SC_RESEEDS %0d, model %0d", label, reseeds_read, record_reseeds[last_clock]));

      // frozen rows hold from the third clock after the commit, and under CMA the alignment holds the
      // rows to its end and derotates them there
      if (mode == int'(MODE_FROZEN)) begin
        for (t = cancel_word + 3; t <= last_clock; t++)
          if (record_moved[t]) begin
            env.error($sformatf("%s: rows YX and YY changed in clock %0d", label, t));
            break;
          end
      end else begin
        for (t = boundary + RESEED_WAIT_CLOCKS + 1; t < align_end; t++)
          if (record_moved[t]) begin
            env.error($sformatf("%s: rows YX and YY changed in clock %0d of the alignment", label, t));
            break;
          end
        if (!record_moved[align_end])
          env.error($sformatf("%s: rows YX and YY not derotated at the end of clock %0d", label, align_end));
      end

      // acquiring to mh_wavg ends with the cancel unless the mode in use is CMA
      for (t = boundary + 1; t <= last_clock; t++)
        if (record_acquiring[t] != (mode == int'(MODE_CMA) || t <= cancel_word + 1)) begin
          env.error($sformatf("%s: acquiring %0b in clock %0d", label, record_acquiring[t], t));
          break;
        end
    endtask

    task body();
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("freq_offset_hz", 10e6);
      mh_chan_set("pol_theta", THETA);
      mh_chan_set("pol_phi", PHI);
      mh_chan_set("snr_db", 18.0);
      power_up();
      program_channel_taps();
      set_all_modes(int'(MODE_AUTO));
      release_datapath();
      acquire();
      foreach (INTERVALS[k]) begin
        if (mh_adapt_probe("adapt_mode", env.word - 2, VICTIM, 0, 0) != int'(MODE_DD))
          env.error($sformatf("sc %0d not in DD-LMS before the degenerate load", VICTIM));
        run_case(INTERVALS[k], DROP[k]);
        watch(4 * SUPERFRAME_CLOCKS);
      end
      run_derotated_case();
      fork
        record();
      join_none
      run_cancel_case(int'(MODE_CMA), CANCEL_LEADS[0]);

      // CMA goes on re-seeding every 96 clocks, a cadence that may never come 17 clocks before a
      // superframe word, so the subcarrier is frozen to let the next commit start it afresh
      set_mode(VICTIM, int'(MODE_FROZEN));
      commit(8'h0);
      watch(SUPERFRAME_CLOCKS);
      run_cancel_case(int'(MODE_FROZEN), CANCEL_LEADS[1]);
      write(reg_addr_of("DEGEN_CFG"), reset_of("DEGEN_CFG"));
      commit(8'h0);
      watch(SUPERFRAME_CLOCKS);
      clocks(words - env.word);
      check_state();
    endtask
  endclass

  function automatic mh_test create_adapt_test(string name, mh_env env);
    t_regs regs;
    t_cma cma;
    t_auto_switch auto_switch;
    t_dd_offset dd_offset;
    t_degenerate degenerate;
    t_leakage leakage;
    t_coef_load_adapt coef_load_adapt;
    t_resets_adapt resets_adapt;
    t_resets_degenerate resets_degenerate;
    t_adapt_delay adapt_delay;
    t_reference_late reference_late;
    t_reseed_wait reseed_wait;
    t_reseed_unlocked reseed_unlocked;
    case (name)
      "t_regs": begin regs = new(env); return regs; end
      "t_cma": begin cma = new(env); return cma; end
      "t_auto_switch": begin auto_switch = new(env); return auto_switch; end
      "t_dd_offset": begin dd_offset = new(env); return dd_offset; end
      "t_degenerate": begin degenerate = new(env); return degenerate; end
      "t_leakage": begin leakage = new(env); return leakage; end
      "t_coef_load_adapt": begin coef_load_adapt = new(env); return coef_load_adapt; end
      "t_resets_adapt": begin resets_adapt = new(env); return resets_adapt; end
      "t_resets_degenerate": begin resets_degenerate = new(env); return resets_degenerate; end
      "t_adapt_delay": begin adapt_delay = new(env); return adapt_delay; end
      "t_reference_late": begin reference_late = new(env); return reference_late; end
      "t_reseed_wait": begin reseed_wait = new(env); return reseed_wait; end
      "t_reseed_unlocked": begin reseed_unlocked = new(env); return reseed_unlocked; end
      default: return null;
    endcase
  endfunction

endpackage
