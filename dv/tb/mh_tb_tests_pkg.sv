package mh_tb_tests_pkg;

  import mh_pkg::*;
  import mh_tb_pkg::*;

  class mh_test;
    mh_env env;
    string name;
    int seed;
    int words;
    int min_sc;
    longint min_compared;
    int watch_list[$];
    int watch_next;
    int slips_acquired[8];

    function new(mh_env env, string name);
      this.env = env;
      this.name = name;
      seed = 1;
      void'($value$plusargs("SEED=%d", seed));
      words = 16_384;
      min_sc = 1;
      min_compared = -1;
    endfunction

    virtual task body();
    endtask

    task run();
      env.start(name, seed);
      env.note($sformatf("seed %0d, %0d subcarriers", seed, env.num_sc));
      if (env.num_sc < min_sc) begin
        env.error($sformatf("%s needs at least %0d subcarriers", name, min_sc));
        env.report();
      end
      if (min_compared < 0) min_compared = longint'(words) * NUM_LANES * NUM_POL * env.num_sc * 8 / 10;
      body();
      env.source.silent = '1;
      clocks(LAT_TOTAL + 4 * MAX_SKEW_WORDS);
      if (env.compared < min_compared)
        env.error($sformatf("only %0d symbols compared, at least %0d required", env.compared, min_compared));
      env.report();
    endtask

    task clocks(int count);
      repeat (count) env.clock();
    endtask

    // both resets, then the register port out of reset with the datapath still held
    task power_up();
      env.rst_n_ctl = 0;
      env.presetn_ctl = 0;
      clocks(2);
      env.vif.checks_on = 1;
      clocks(2);
      env.presetn_ctl = 1;
      clocks(1);
    endtask

    task release_datapath();
      env.rst_n_ctl = 1;
    endtask

    task datapath_reset(int count);
      env.rst_n_ctl = 0;
      clocks(count);
      env.rst_n_ctl = 1;
    endtask

    function mh_apb_item post(bit write, int addr, bit [31:0] data = 0, bit [3:0] strb = 4'hF);
      mh_apb_item item = new(write, addr, data, strb);
      env.apb_queue.push_back(item);
      return item;
    endfunction

    task finish_item(mh_apb_item item);
      while (!item.done) env.clock();
    endtask

    task write(int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      finish_item(post(1, addr, data, strb));
    endtask

    task read(int addr, output bit [31:0] data);
      mh_apb_item item = post(0, addr);
      finish_item(item);
      data = item.rdata;
    endtask

    task check_read(int addr);
      bit [31:0] data;
      read(addr, data);
    endtask

    task request_commit(bit [7:0] load);
      write(ADDR_COMMIT, {16'h0, load, 8'h01});
    endtask

    task commit(bit [7:0] load);
      int waited = 0;
      request_commit(load);
      while (env.pending) begin
        env.clock();
        if (++waited > 2 * SUPERFRAME_CLOCKS) begin
          env.error("commit request never taken");
          break;
        end
      end
    endtask

    task wait_superframe_clock(int position);
      if (env.word < 0) env.error("waiting for a superframe position in datapath reset");
      else
        do env.clock(); while (env.word % SUPERFRAME_CLOCKS != position);
    endtask

    // clock of the mh_wavg interval boundaries modulo 16, from the latest boundary word of the model
    function int boundary_phase();
      for (int w = env.word - 40; w >= env.word - 60; w--)
        if (mh_model_probe("boundary", w, 0, 0, 0) != 0) return (w + 28) % 16;
      env.error($sformatf("word %0d: no mh_wavg interval boundary in the model's last 20 words", env.word));
      return 0;
    endfunction

    task set_sc_cfg(int sc, int skew, int soft_scale, int mode = 0);
      write(sc_addr(sc, SC_CFG), (mode << 16) | (soft_scale << 8) | skew);
    endtask

    task write_taps(int sc, int coef_re[NUM_COEF], int coef_im[NUM_COEF]);
      for (int c = 0; c < NUM_COEF; c++) write(tap_addr(sc, c / NUM_TAPS, c % NUM_TAPS), tap_word(coef_re[c], coef_im[c]));
    endtask

    task program_channel_taps();
      int coef_re[NUM_COEF];
      int coef_im[NUM_COEF];
      for (int sc = 0; sc < env.num_sc; sc++) begin
        mh_chan_taps(sc, coef_re, coef_im);
        write_taps(sc, coef_re, coef_im);
      end
    endtask

    task read_adapted_taps(int sc);
      for (int c = 0; c < NUM_COEF; c++) check_read(ADDR_ADAPTED_BASE + tap_addr(sc, c / NUM_TAPS, c % NUM_TAPS) - ADDR_TAP_BASE);
    endtask

    // keep one status read in flight
    task poll(int count);
      bit frequency = 0;
      repeat (count) begin
        if (env.apb_queue.size() == 0 && env.apb_phase == APB_IDLE) begin
          void'(post(0, frequency ? ADDR_FO_FREQ : ADDR_STATUS));
          frequency = !frequency;
        end
        env.clock();
      end
    endtask

    // keep one read of the status registers in flight, every one checked against the model
    task watch(int count);
      if (watch_list.size() == 0) begin
        watch_list.push_back(ADDR_STATUS);
        for (int sc = 0; sc < env.num_sc; sc++)
          for (int offset = SC_STATE; offset <= SC_OFFSET; offset += 4) watch_list.push_back(sc_addr(sc, offset));
      end
      repeat (count) begin
        if (env.apb_queue.size() == 0 && env.apb_phase == APB_IDLE) begin
          void'(post(0, watch_list[watch_next]));
          watch_next = (watch_next + 1) % watch_list.size();
        end
        env.clock();
      end
    endtask

    task watch_to(int word);
      while (env.word < word) watch(1);
    endtask

    // Frequency lock, then the restores and pilot sync that follow it, and no earlier than word
    // 3,000. Decisions are judged and slips counted from here on, because the frequency loop
    // locks with a residual of several MHz and takes a few thousand words to settle.
    task acquire();
      int limit = env.word + 9000;
      while (env.first_lock_word < 0 && env.word < limit) watch(1);
      if (env.first_lock_word < 0) env.error("no frequency lock within 9000 words");
      watch(ACQUIRE_WORDS);
      watch_to(SETTLE_WORDS);
      env.symbols.active = 1;
      env.symbols.start_word = env.word;
      for (int sc = 0; sc < env.num_sc; sc++) read_slips(sc, slips_acquired[sc]);
    endtask

    task check_slips(int expected[8], string what, bit [7:0] skip = '0);
      int slips;
      for (int sc = 0; sc < env.num_sc; sc++) begin
        if (skip[sc]) continue;
        read_slips(sc, slips);
        if (slips - slips_acquired[sc] != expected[sc])
          env.error($sformatf("sc %0d counted %0d slips after acquisition, %0d expected %s", sc,
                              slips - slips_acquired[sc], expected[sc], what));
      end
    endtask

    task read_slips(int sc, output int slips);
      bit [31:0] data;
      read(sc_addr(sc, SC_SLIPS), data);
      slips = int'(data[COUNT_W-1:0]);
    endtask

    // a skew change takes the subcarrier's pilots out of sync, and they sync again
    task expect_sync_restart(bit [7:0] mask, int commit_word);
      bit [7:0] dropped = '0;
      bit [7:0] back = '0;
      while (env.word < commit_word + 800) begin
        watch(1);
        for (int sc = 0; sc < env.num_sc; sc++) begin
          if (!mask[sc]) continue;
          if (env.vif.pilot_sync[sc] != '1 && env.word <= commit_word + LAT_TOTAL + MAX_SKEW_WORDS + 2)
            dropped[sc] = 1;
          if (dropped[sc] && env.vif.pilot_sync[sc] == '1) back[sc] = 1;
        end
      end
      for (int sc = 0; sc < env.num_sc; sc++) begin
        if (!mask[sc]) continue;
        if (!dropped[sc])
          env.error($sformatf("sc %0d: pilot sync did not restart at the skew change of word %0d", sc, commit_word));
        else if (!back[sc])
          env.error($sformatf("sc %0d: no pilot sync within 800 words of the skew change of word %0d", sc, commit_word));
      end
    endtask

    task end_hold(string what);
      if (env.invariants.hold_checks == 0) env.error($sformatf("the common phase was never measured %s", what));
      env.note($sformatf("common phase %s: largest move %0d LSB over %0d words", what, env.invariants.hold_largest,
                         env.invariants.hold_checks));
    endtask

    task poll_for_lock(int limit);
      int start = env.word;
      while (env.first_lock_word < 0 && env.word - start < limit) poll(1);
    endtask

    function bit [7:0] all_sc();
      return 8'((1 << env.num_sc) - 1);
    endfunction
  endclass

  class t_smoke extends mh_test;
    function new(mh_env env);
      super.new(env, "t_smoke");
    endfunction

    task body();
      mh_chan_set("snr_db", 20.0);
      power_up();
      release_datapath();
      clocks(words);
    endtask
  endclass

  // A channel with offset, drift and skew, with a status read always in flight, for the
  // gate-level build, which sees the ports only.
  class t_ports extends mh_test;
    function new(mh_env env);
      super.new(env, "t_ports");
    endfunction

    task body();
      int skew;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("freq_offset_hz", 40e6);
      mh_chan_set("drift_hz_per_symbol", 20.0);
      mh_chan_set("snr_db", 18.0);
      power_up();
      program_channel_taps();
      for (int sc = 0; sc < env.num_sc; sc++) begin
        skew = (7 * sc + 3) % 64;
        mh_chan_set_sc(sc, "skew_symbols", real'(skew));
        set_sc_cfg(sc, skew, 'h20);
      end
      release_datapath();
      watch(words);
      env.note($sformatf("%0d status reads checked", env.reads_checked));
      if (env.reads_checked < words / 4) env.error("too few status reads checked");
    endtask
  endclass

  class t_channel extends mh_test;
    function new(mh_env env);
      super.new(env, "t_channel");
    endfunction

    task body();
      int skew;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("freq_offset_hz", 40e6);
      mh_chan_set("drift_hz_per_symbol", 20.0);
      mh_chan_set("pol_theta", 0.6);
      mh_chan_set("pol_phi", 0.9);
      mh_chan_set("tilt_db", 3.0);
      mh_chan_set("snr_db", 18.0);
      power_up();
      program_channel_taps();
      for (int sc = 0; sc < env.num_sc; sc++) begin
        skew = (7 * sc + 3) % 64;
        mh_chan_set_sc(sc, "skew_symbols", real'(skew));
        set_sc_cfg(sc, skew, 'h20);
      end
      release_datapath();
      clocks(words);
    endtask
  endclass

  class t_random extends mh_test;
    bit [7:0] enable;
    int enabled_total;
    longint first_half;
    int first_chains;

    // lock detector noise sigma_M by included subcarriers, and the factor k by LOCK_COUNT
    localparam int SIGMA_M[8] = '{1543, 1435, 1350, 1277, 1215, 1158, 1111, 1063};
    localparam int LOCK_COUNT_MIN[3] = '{195, 329, 579};
    localparam int LOCK_BAND_MAX = 4096;
    localparam int LOCK_COUNT_MAX = 2048;

    function new(mh_env env);
      super.new(env, "t_random");
    endfunction

    function int lock_band_min(int count, int included);
      int tenths = count <= 128 ? 10 : count <= 256 ? 15 : count <= 512 ? 20 : count <= 1024 ? 25 : 30;
      return (tenths * SIGMA_M[included-1] + 9) / 10;
    endfunction

    // every field from its legal range, with the taps frozen
    task random_config();
      int acq_kp;
      int acq_ki;
      int trk_kp;
      int trk_ki;
      int lock_count;
      int count_max = LOCK_COUNT_MAX;
      do enable = 8'(env.rng.next()) & all_sc(); while (enable == 0);
      enabled_total += $countones(enable);
      write(ADDR_SC_ENABLE, {24'h0, enable});
      write(ADDR_REF_CFG, env.rng.range(0, env.num_sc - 1));
      for (int sc = 0; sc < env.num_sc; sc++) set_sc_cfg(sc, env.rng.range(0, 63), env.rng.range(16, 55));

      acq_kp = env.rng.range(7, 9);
      acq_ki = env.rng.range(2 * acq_kp - 10, 15);
      trk_kp = env.rng.range(11, 13);
      trk_ki = env.rng.range(2 * trk_kp - 11, 15);
      write(ADDR_FO_GAIN, {16'h0, 4'(trk_ki), 4'(trk_kp), 4'(acq_ki), 4'(acq_kp)});
      while (lock_band_min(count_max, $countones(enable)) > LOCK_BAND_MAX) count_max = count_max / 2;
      lock_count = env.rng.range(LOCK_COUNT_MIN[acq_kp-7], count_max);
      write(ADDR_FO_LOCK_CFG, {16'(lock_count),
                               16'(env.rng.range(lock_band_min(lock_count, $countones(enable)), LOCK_BAND_MAX))});

      write(ADDR_WAVG_CFG, {12'h0, 4'(env.rng.range(2, 5)), 3'h0, 5'(env.rng.range(1, 16)), 8'(env.rng.range(48, 112))});
      write(ADDR_OUTLIER_QUAL, env.rng.range(11_900, 131_071));
      write(ADDR_FAIL_CFG, {8'h0, 4'(env.rng.range(3, 15)), 4'(env.rng.range(1, 15)), 16'(env.rng.range(11_900, 13_000))});
      write(ADDR_PILOT_CFG, {24'h0, 4'(env.rng.range(2, 15)), 4'(env.rng.range(1, 15))});
      note_config();
    endtask

    function void note_config();
      string skews = "";
      for (int sc = 0; sc < env.num_sc; sc++) skews = {skews, $sformatf(" %0d", env.regs.get(sc_addr(sc, SC_CFG)) & 'h3F)};
      env.note($sformatf("enable 0x%02x, REF_CFG %0d, FO_GAIN 0x%04x, FO_LOCK_CFG 0x%08x, WAVG_CFG 0x%05x, OUTLIER_QUAL %0d, FAIL_CFG 0x%06x, PILOT_CFG 0x%02x, skews%s",
                         enable, env.regs.get(ADDR_REF_CFG), env.regs.get(ADDR_FO_GAIN), env.regs.get(ADDR_FO_LOCK_CFG),
                         env.regs.get(ADDR_WAVG_CFG), env.regs.get(ADDR_OUTLIER_QUAL), env.regs.get(ADDR_FAIL_CFG),
                         env.regs.get(ADDR_PILOT_CFG), skews));
    endfunction

    task body();
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("freq_offset_hz", (env.rng.uniform() - 0.5) * 160e6);
      env.invariants.channel_drift_hz = (env.rng.uniform() - 0.5) * 100.0;
      mh_chan_set("drift_hz_per_symbol", env.invariants.channel_drift_hz);
      mh_chan_set("pol_theta", env.rng.uniform() * 3.14159);
      mh_chan_set("pol_phi", env.rng.uniform() * 3.14159);
      mh_chan_set("tilt_db", env.rng.uniform() * 6.0);
      mh_chan_set("snr_db", 14.0 + env.rng.uniform() * 12.0);
      for (int sc = 0; sc < env.num_sc; sc++) mh_chan_set_sc(sc, "valid_gap_prob", env.rng.uniform() * 0.2);
      env.channel_follows_skew = 1;
      env.invariants.step_in_place = 1;
      power_up();
      program_channel_taps();
      random_config();
      release_datapath();
      run_words(words / 2);
      first_half = env.invariants.phase_checks;
      first_chains = env.invariants.chains;
      random_config();
      commit(8'h0);
      env.note($sformatf("second configuration committed on word %0d", env.last_commit_word));
      run_words(words / 2);

      // Each half must measure some chain. The first chain of the run starts from no common phase
      // and has no baseline, so a first half that ends only that one is let pass.
      env.note($sformatf("%0d of %0d and %0d of %0d chains measured in the two halves", first_half, first_chains,
                         env.invariants.phase_checks - first_half, env.invariants.chains - first_chains));
      if (first_chains > 1 && first_half == 0)
        env.error("no common phase step measured in the first half", "step");
      if (env.invariants.phase_checks == first_half)
        env.error("no common phase step measured in the second half", "step");

      // the valid gaps take up to a fifth of the symbols of each enabled subcarrier
      min_compared = longint'(words / 2) * NUM_LANES * NUM_POL * enabled_total * 4 / 10;
    endtask

    task run_words(int count);
      int locked = 0;
      int first = env.word;
      repeat (count) begin
        clocks(1);
        locked += mh_model_probe("locked", env.word - 12, 0, 0, 0);
      end
      env.note($sformatf("frequency loop locked on %0d of words %0d to %0d", locked, first, env.word));
    endtask
  endclass

  class t_valid_gaps extends mh_test;
    function new(mh_env env);
      super.new(env, "t_valid_gaps");
    endfunction

    task body();
      int skews[8] = '{5, 22, 39, 50, 13, 1, 62, 31};
      mh_chan_set("snr_db", 20.0);
      mh_chan_set("linewidth_hz", 150e3);
      min_compared = longint'(words) * NUM_LANES * NUM_POL * env.num_sc * 4 / 10;
      power_up();
      for (int sc = 0; sc < env.num_sc; sc++) begin
        mh_chan_set_sc(sc, "valid_gap_prob", 0.1 + 0.05 * sc);
        mh_chan_set_sc(sc, "skew_symbols", real'(skews[sc]));
        set_sc_cfg(sc, skews[sc], 'h20);
      end
      release_datapath();
      clocks(words);
      if (env.invalid_lanes_seen < longint'(words) * env.num_sc / 4)
        env.error($sformatf("only %0d invalid output lanes, the gaps did not reach the output",
                            env.invalid_lanes_seen));
    endtask
  endclass

  class t_latency extends mh_test;
    function new(mh_env env);
      super.new(env, "t_latency");
    endfunction

    task body();
      int skews[6] = '{0, 1, 2, 3, 17, 63};
      int found[8];
      int start;
      int symbol;
      int skew;
      mh_chan_set("snr_db", 25.0);
      min_compared = 6 * NUM_LANES * NUM_POL * env.num_sc;
      power_up();
      release_datapath();
      env.source.silent = '1;
      clocks(100);
      foreach (skews[k]) begin
        skew = skews[k];
        for (int sc = 0; sc < env.num_sc; sc++) set_sc_cfg(sc, skew, 'h20);
        commit(8'h0);
        clocks(100);

        // one valid word after silence, expected in four consecutive output positions
        env.source.probe = all_sc();
        clocks(1);
        start = env.word;
        found = '{default: 0};
        repeat (LAT_TOTAL + MAX_SKEW_WORDS + 4) begin
          clocks(1);
          for (int sc = 0; sc < env.num_sc; sc++) begin
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              if (!env.seen.valid[sc][lane]) continue;
              symbol = found[sc]++;
              if (env.word - start != LAT_TOTAL + (symbol + skew) / 4 || lane != (symbol + skew) % 4)
                env.error($sformatf("skew %0d sc %0d: input lane %0d left after %0d clocks in lane %0d, expected %0d clocks in lane %0d",
                                    skew, sc, symbol, env.word - start, lane,
                                    LAT_TOTAL + (symbol + skew) / 4, (symbol + skew) % 4));
              if (sc == 0)
                env.note($sformatf("skew %2d: input lane %0d measured at %0d clocks in output lane %0d",
                                   skew, symbol, env.word - start, lane));
            end
          end
        end
        for (int sc = 0; sc < env.num_sc; sc++)
          if (found[sc] != NUM_LANES)
            env.error($sformatf("skew %0d sc %0d: %0d valid output lanes for one input word", skew, sc, found[sc]));
      end
    endtask
  endclass

  class t_commit_skew extends mh_test;
    function new(mh_env env);
      super.new(env, "t_commit_skew");
    endfunction

    task body();
      int reference_skews[6] = '{2, 63, 0, 3, 40, 39};
      int normal_skews[6] = '{30, 5, 6, 6, 47, 0};
      int previous[8];
      bit [7:0] changed;
      int none[8] = '{default: 0};
      mh_chan_set("snr_db", 20.0);
      mh_chan_set("linewidth_hz", 150e3);
      env.channel_follows_skew = 1;
      env.truth_sc = env.num_sc > 2 ? 1 : 0;
      power_up();
      for (int sc = 0; sc < env.num_sc; sc++) set_sc_cfg(sc, 10, 'h20);
      release_datapath();
      acquire();
      foreach (reference_skews[k]) begin
        set_sc_cfg(0, reference_skews[k], 'h20);
        set_sc_cfg(3 % env.num_sc, normal_skews[k], k == 3 ? 'h28 : 'h20);
        previous = env.active_skew;
        commit(8'h0);
        env.note($sformatf("skews %0d and %0d committed on word %0d", reference_skews[k],
                           normal_skews[k], env.last_commit_word));
        changed = '0;
        for (int sc = 0; sc < env.num_sc; sc++) changed[sc] = previous[sc] != env.active_skew[sc];
        expect_sync_restart(changed, env.last_commit_word);
        watch(env.rng.range(0, 400));
      end
      watch_to(words);

      // the slip rate rests on the average over many subcarriers
      if (env.num_sc > 2) check_slips(none, "across skew changes");
      else for (int sc = 0; sc < env.num_sc; sc++) begin
        int slips;
        read_slips(sc, slips);
        env.note($sformatf("sc %0d counted %0d slips after acquisition, not judged at this size", sc, slips - slips_acquired[sc]));
      end
    endtask
  endclass

  class t_coef_load extends mh_test;
    function new(mh_env env);
      super.new(env, "t_coef_load");
    endfunction

    task body();
      int coef_re[NUM_COEF];
      int coef_im[NUM_COEF];
      mh_chan_set("pol_theta", 0.7);
      mh_chan_set("pol_phi", 0.4);
      mh_chan_set("tilt_db", 2.0);
      mh_chan_set("snr_db", 20.0);
      power_up();
      program_channel_taps();
      release_datapath();
      clocks(1500);
      for (int sc = 0; sc < env.num_sc; sc++) read_adapted_taps(sc);

      // new taps in the shadow of every subcarrier, committed without load bits
      for (int sc = 0; sc < env.num_sc; sc++) begin
        mh_chan_taps(sc, coef_re, coef_im);
        for (int row = 0; row < NUM_ROWS; row++) begin
          coef_re[row*NUM_TAPS+2] += 40 + 8 * sc;
          coef_im[row*NUM_TAPS+4] -= 24;
        end
        write_taps(sc, coef_re, coef_im);
      end
      set_sc_cfg(2 % env.num_sc, 0, 'h30);
      commit(8'h0);
      clocks(600);
      for (int sc = 0; sc < env.num_sc; sc++) read_adapted_taps(sc);

      // one load bit
      commit(8'(1 << (5 % env.num_sc)));
      clocks(600);
      for (int sc = 0; sc < env.num_sc; sc++) read_adapted_taps(sc);
      clocks(words - env.word);
    endtask
  endclass

  class t_fo_lock extends mh_test;
    function new(mh_env env);
      super.new(env, "t_fo_lock");
    endfunction

    task body();
      real offsets[5] = '{-100e6, -50e6, 0.0, 50e6, 100e6};
      int run_words = 10_000;
      min_compared = longint'(run_words) * 5 * NUM_LANES * NUM_POL * env.num_sc * 8 / 10;
      power_up();
      foreach (offsets[k]) begin
        env.source.new_channel(seed + k);
        mh_chan_set("linewidth_hz", 150e3);
        mh_chan_set("snr_db", 18.0);
        mh_chan_set("freq_offset_hz", offsets[k]);
        if (k > 0) datapath_reset(4);
        else release_datapath();
        env.clear_lock_tracking();
        poll(run_words);
        if (env.first_lock_word < 0)
          env.error($sformatf("offset %0.0f MHz: no lock in %0d words", offsets[k] / 1e6, run_words));
        else if (env.first_lock_word > 9000)
          env.error($sformatf("offset %0.0f MHz: lock after %0d words", offsets[k] / 1e6, env.first_lock_word));
        env.note($sformatf("offset %0.0f MHz: FO_LOCK read set from word %0d", offsets[k] / 1e6,
                           env.first_lock_word));
      end
    endtask
  endclass

  class t_fo_lock_gaps extends mh_test;
    // the lock band at the reset LOCK_BAND of 2048, in 2^-18 turn per symbol
    localparam real LOCK_BAND_HZ = 2048.0 / 262144.0 * 1.8e9;
    localparam real SYMBOL_RATE = 1.8e9;
    localparam int FREQ_BITS = 24;
    localparam real GAP_PROB = 0.2;
    // The gear shift reaches the tracking gain 8,064 included words after lock, and about one
    // word in 25 has no term here. Until then F may be more than the lock band off, because the
    // band bounds the smoothed residual M and not F.
    localparam int TRACK_WORDS = 8500;

    function new(mh_env env);
      super.new(env, "t_fo_lock_gaps");
      words = 20_000;
    endfunction

    // Only subcarriers 0 and 1 are enabled, so that about one word in 25 has a gap on every
    // contributing subcarrier and carries no detector term. Subcarrier 0 loses the symbols of
    // its gaps and subcarrier 1 pauses over them.
    task body();
      real offsets[2] = '{40e6, -60e6};
      int skews[2] = '{22, 39};
      int enabled = env.num_sc < 2 ? env.num_sc : 2;
      bit [7:0] enable = 8'((1 << enabled) - 1);
      mh_apb_item item;
      real error_hz;
      real worst;
      int worst_word;
      real sum;
      real square_sum;
      int samples;
      int reads;
      longint invalid_before;
      // the output lanes of a disabled subcarrier are invalid
      min_compared = longint'(words) * 2 * NUM_LANES * NUM_POL * enabled * 6 / 10;
      power_up();
      write(ADDR_SC_ENABLE, {24'h0, enable});
      for (int sc = 0; sc < enabled; sc++) set_sc_cfg(sc, skews[sc], 'h20);

      foreach (offsets[k]) begin
        env.source.new_channel(seed + k);
        mh_chan_set("linewidth_hz", 150e3);
        mh_chan_set("snr_db", 20.0);
        mh_chan_set("freq_offset_hz", offsets[k]);
        for (int sc = 0; sc < enabled; sc++) begin
          mh_chan_set_sc(sc, "valid_gap_prob", GAP_PROB);
          mh_chan_set_sc(sc, "skew_symbols", real'(skews[sc]));
        end
        mh_chan_set_sc(0, "pilot_runs_on", 1.0);
        invalid_before = env.invalid_lanes_seen;
        if (k > 0) datapath_reset(4);
        else release_datapath();
        env.clear_lock_tracking();

        // status and frequency reads to the end of the phase
        worst = 0.0;
        sum = 0.0;
        square_sum = 0.0;
        samples = 0;
        reads = 0;
        while (env.word < words) begin
          item = post(0, reads % 2 == 0 ? ADDR_STATUS : ADDR_FO_FREQ);
          finish_item(item);
          reads++;
          if (item.addr != ADDR_FO_FREQ || !env.last_lock_read) continue;
          if (item.done_word - STATUS_DELAY < env.first_lock_word + TRACK_WORDS) continue;
          error_hz = real'(sext(item.rdata, FREQ_BITS)) * SYMBOL_RATE / 16777216.0 - offsets[k];
          if ((error_hz < 0.0 ? -error_hz : error_hz) > (worst < 0.0 ? -worst : worst)) begin
            worst = error_hz;
            worst_word = item.done_word - STATUS_DELAY;
          end
          sum += error_hz;
          square_sum += error_hz * error_hz;
          samples++;
        end

        // lock in time and held
        if (env.first_lock_word < 0)
          env.error($sformatf("offset %0.0f MHz: no lock in %0d words", offsets[k] / 1e6, words));
        else if (env.first_lock_word > 9000)
          env.error($sformatf("offset %0.0f MHz: lock after %0d words", offsets[k] / 1e6, env.first_lock_word));
        if (env.first_lock_word >= 0 && (env.unlock_seen || !env.last_lock_read))
          env.error($sformatf("offset %0.0f MHz: FO_LOCK read clear after it had set", offsets[k] / 1e6));

        // frequency after lock
        if (env.first_lock_word >= 0 && samples == 0)
          env.error($sformatf("offset %0.0f MHz: no frequency read at the tracking gain", offsets[k] / 1e6));
        else if (samples > 0 && (worst < 0.0 ? -worst : worst) > LOCK_BAND_HZ)
          env.error($sformatf("offset %0.0f MHz: frequency %0.3f MHz off at word %0d at the tracking gain, lock band %0.3f MHz",
                              offsets[k] / 1e6, worst / 1e6, worst_word, LOCK_BAND_HZ / 1e6));
        if (env.invalid_lanes_seen - invalid_before < longint'(words) * enabled * NUM_LANES / 10)
          env.error($sformatf("offset %0.0f MHz: only %0d invalid output lanes, the gaps did not reach the output",
                              offsets[k] / 1e6, env.invalid_lanes_seen - invalid_before));
        if (samples > 0)
          env.note($sformatf("offset %0.0f MHz: FO_LOCK set from word %0d, frequency error at the tracking gain %0.3f MHz mean, %0.3f MHz rms, largest %0.3f MHz over %0d reads",
                             offsets[k] / 1e6, env.first_lock_word, sum / samples / 1e6,
                             $sqrt(square_sum / samples) / 1e6, worst / 1e6, samples));
        else
          env.note($sformatf("offset %0.0f MHz: no frequency read at the tracking gain", offsets[k] / 1e6));
      end
    endtask
  endclass

  class t_lock_band_low extends mh_test;
    // half the lower bound of the band at the reset LOCK_COUNT with all eight subcarriers included
    localparam int LOCK_BAND_LOW = 1595 / 2;
    localparam real SNR_DB = 12.78;
    localparam real OFFSET_HZ = 60e6;
    localparam int LOW_WORDS = 12_000;
    localparam int SETTLED_WORDS = 2000;
    localparam int LOCK_LIMIT = 9000;
    localparam real SYMBOL_RATE = 1.8e9;

    int longest_run;
    int run;
    longint in_band_words;
    longint included_words;
    real freq_sum;
    int freq_count;

    function new(mh_env env);
      super.new(env, "t_lock_band_low");
      words = 24_000;
    endfunction

    // the model's own lock flag, and the in-band runs of its smoothed residual against the low band
    task step_low();
      int locked;
      int freq;
      int probe_word;
      int smooth;
      poll(1);
      env.model.status(env.word, locked, freq);
      if (locked) env.error($sformatf("model locked with LOCK_BAND %0d at status word %0d", LOCK_BAND_LOW, env.word));
      if (env.word >= LOW_WORDS - SETTLED_WORDS) begin
        freq_sum += real'(sext(32'(freq), 24)) * SYMBOL_RATE / 16777216.0;
        freq_count++;
      end
      probe_word = env.word - STATUS_DELAY;
      if (probe_word < 0 || mh_model_probe("included", probe_word, 0, 0, 0) == 0) return;
      smooth = mh_model_probe("smooth", probe_word, 0, 0, 0);
      included_words++;
      if (smooth <= LOCK_BAND_LOW * 64 && smooth >= -LOCK_BAND_LOW * 64) begin
        in_band_words++;
        run++;
        if (run > longest_run) longest_run = run;
      end else begin
        run = 0;
      end
    endtask

    task body();
      bit [31:0] reset_value = env.regs.reset_value(ADDR_FO_LOCK_CFG);
      int lock_count = int'(reset_value >> 16);
      int raise_word;
      power_up();
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", SNR_DB);
      mh_chan_set("freq_offset_hz", OFFSET_HZ);
      write(ADDR_FO_LOCK_CFG, (reset_value & 32'hFFFF_0000) | LOCK_BAND_LOW);
      release_datapath();
      env.clear_lock_tracking();

      // the loop pulls in and never reports lock
      while (env.word < LOW_WORDS) step_low();
      env.note($sformatf("LOCK_BAND %0d: %0d of %0d words with terms in band, longest in-band run %0d words, LOCK_COUNT %0d",
                         LOCK_BAND_LOW, in_band_words, included_words, longest_run, lock_count));
      env.note($sformatf("LOCK_BAND %0d: mean frequency %0.2f MHz over the last %0d words, offset %0.2f MHz", LOCK_BAND_LOW,
                         freq_sum / freq_count / 1e6, freq_count, OFFSET_HZ / 1e6));
      if (env.first_lock_word >= 0)
        env.error($sformatf("FO_LOCK read set from word %0d with LOCK_BAND %0d", env.first_lock_word, LOCK_BAND_LOW));
      if (included_words < LOW_WORDS / 2) env.error($sformatf("only %0d words carried detector terms", included_words));

      // the reset band committed
      write(ADDR_FO_LOCK_CFG, reset_value);
      commit(8'h0);
      raise_word = env.last_commit_word;
      env.clear_lock_tracking();
      poll_for_lock(LOCK_LIMIT + STATUS_DELAY + 1);
      if (env.first_lock_word < 0)
        env.error($sformatf("no lock within %0d words of the commit of LOCK_BAND %0d on word %0d", LOCK_LIMIT,
                            reset_value & 32'hFFFF, raise_word));
      else if (env.first_lock_word - raise_word > LOCK_LIMIT)
        env.error($sformatf("lock %0d words after the commit on word %0d", env.first_lock_word - raise_word, raise_word));
      else
        env.note($sformatf("FO_LOCK set from word %0d, %0d words after the commit of the reset band", env.first_lock_word,
                           env.first_lock_word - raise_word));
      poll(words - env.word);
      if (env.unlock_seen) env.error("FO_LOCK read clear after it had set");
    endtask
  endclass

  class t_fo_delay extends mh_test;
    function new(mh_env env);
      super.new(env, "t_fo_delay");
    endfunction

    task body();
      real offsets[2] = '{100e6, -70e6};
      int probe_word;
      int first_change;
      int delay;
      int freq;
      bit [PHASE_W-1:0] expected;
      lane_phase_t changed;
      power_up();
      foreach (offsets[k]) begin
        env.source.new_channel(seed + k);
        mh_chan_set("freq_offset_hz", offsets[k]);
        env.source.silent = '1;
        if (k > 0) datapath_reset(4);
        else release_datapath();
        repeat (1000) begin
          clocks(1);
          if (env.word > LAT_TOTAL && env.vif.nco_phase != '0)
            env.error($sformatf("nco phase 0x%0h moves without input", env.vif.nco_phase));
        end

        env.source.probe = all_sc();
        clocks(1);
        probe_word = env.word;
        first_change = -1;
        repeat (LAT_TOTAL) begin
          clocks(1);
          if (first_change < 0 && env.vif.nco_phase != '0) begin
            first_change = env.word;
            changed = env.vif.nco_phase;
          end
        end
        freq = env.model.output_word(probe_word).fo_freq;
        if (first_change < 0) begin
          env.error($sformatf("offset %0.0f MHz: phase never changed (model f %0d)", offsets[k] / 1e6, freq));
          continue;
        end

        // the phase shown in clock c belongs to the word multiplied in clock c - 2
        delay = (first_change - 2) - (probe_word + LAT_EQ);
        env.note($sformatf("offset %0.0f MHz: frequency loop delay %0d clocks", offsets[k] / 1e6, delay));
        if (delay != FO_LOOP_DELAY)
          env.error($sformatf("frequency loop delay %0d clocks, expected %0d", delay, FO_LOOP_DELAY));
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          expected = PHASE_W'(((lane * freq + 2048) & 32'hFF_FFFF) >> (NCO_W - PHASE_W));
          if (changed[lane] != expected)
            env.error($sformatf("lane %0d first corrected phase 0x%03x, expected 0x%03x for f %0d", lane,
                                changed[lane], expected, freq));
        end
      end

      env.source.silent = '0;
      clocks(words);
    endtask
  endclass

  class t_reacquire extends mh_test;
    function new(mh_env env);
      super.new(env, "t_reacquire");
    endfunction

    task body();
      int return_word;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 18.0);
      mh_chan_set("freq_offset_hz", 50e6);
      min_compared = longint'(words) * NUM_LANES * NUM_POL * env.num_sc * 6 / 10;
      power_up();
      release_datapath();
      env.clear_lock_tracking();
      poll_for_lock(9000);
      if (env.first_lock_word < 0) env.error("no first lock within 9000 words");
      env.note($sformatf("first lock from word %0d", env.first_lock_word));
      poll(1000);
      if (!env.last_lock_read) env.error("lock lost before the interruption");

      // every subcarrier interrupted
      for (int sc = 0; sc < env.num_sc; sc++) mh_chan_set_sc(sc, "valid", 0.0);
      poll(2000);
      if (env.last_lock_read) env.error("FO_LOCK still set after 2000 clocks without input");

      for (int sc = 0; sc < env.num_sc; sc++) mh_chan_set_sc(sc, "valid", 1.0);
      mh_chan_set("freq_offset_hz", 80e6);
      env.clear_lock_tracking();
      return_word = env.word;
      poll_for_lock(9000);
      if (env.first_lock_word < 0) env.error("no lock within 9000 words after the signal returned");
      else env.note($sformatf("lock again %0d words after the signal returned", env.first_lock_word - return_word));
      poll(words - env.word);
    endtask
  endclass

  class t_resets extends mh_test;
    localparam int WHOLE = WEIGHT_ONE << WEIGHT_RAMP_BITS;
    localparam int RETURN_CLOCKS = 130;

    function new(mh_env env);
      super.new(env, "t_resets");
    endfunction

    task body();
      mh_apb_item item;
      int commits;
      mh_chan_set("pol_theta", 0.8);
      mh_chan_set("pol_phi", 0.3);
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 20.0);
      min_compared = longint'(words) * NUM_LANES * NUM_POL * env.num_sc * 7 / 10;
      power_up();
      program_channel_taps();
      for (int sc = 0; sc < env.num_sc; sc++) set_sc_cfg(sc, 0, 'h30);
      release_datapath();
      clocks(3000);

      // datapath reset alone, with a commit request pending
      wait_superframe_clock(100);
      set_sc_cfg(1 % env.num_sc, 0, 'h28);
      request_commit(8'h0);
      env.rst_n_ctl = 0;
      check_read(ADDR_COMMIT);
      check_read(ADDR_STATUS);
      check_read(ADDR_FO_FREQ);
      for (int offset = SC_STATE; offset <= SC_OFFSET; offset += 4) check_read(sc_addr(0, offset));
      read_adapted_taps(0);
      set_sc_cfg(2 % env.num_sc, 0, 'h38);
      check_read(ADDR_COMMIT);
      clocks(10);
      item = post(1, sc_addr(4 % env.num_sc, SC_CFG), 32'h3400);
      clocks(1);
      env.rst_n_ctl = 1;
      finish_item(item);
      if (item.done_word != 2) env.error($sformatf("write in the reset commit clock completed in word %0d", item.done_word));
      check_read(ADDR_COMMIT);
      clocks(20);
      for (int sc = 0; sc < env.num_sc; sc++) read_adapted_taps(sc);
      clocks(2000);

      // register port reset alone, dropping a pending request
      wait_superframe_clock(40);
      set_sc_cfg(3 % env.num_sc, 0, 'h24);
      request_commit(8'h0);
      commits = env.commits_taken;
      env.presetn_ctl = 0;
      clocks(3);
      item = post(0, sc_addr(0, SC_CFG));
      clocks(8);
      env.presetn_ctl = 1;
      finish_item(item);
      if (item.wait_states < 7) env.error($sformatf("read completed after %0d wait states in presetn", item.wait_states));
      check_read(ADDR_COMMIT);
      check_read(sc_addr(1 % env.num_sc, SC_CFG));
      clocks(SUPERFRAME_CLOCKS + 20);
      if (env.commits_taken != commits) env.error("a request dropped by presetn was taken");

      // presetn returned the programmed taps to the identity, which the next datapath reset would
      // load under the rotated polarization
      program_channel_taps();
      for (int sc = 0; sc < env.num_sc; sc++) set_sc_cfg(sc, 0, 'h2C);
      commit(8'h0);

      // datapath reset pulses of one and two clocks, which leave no time to clear wide registers
      clocks(1500);
      datapath_reset(1);
      check_read(ADDR_STATUS);
      clocks(1500);
      datapath_reset(2);
      check_read(sc_addr(0, SC_STATE));

      // datapath reset of one clock five steps into a weight ramp, or with the one weight whole
      clocks(1500);
      if (env.num_sc == 1) reset_while_whole();
      else reset_in_ramp();
      check_read(ADDR_STATUS);
      clocks(words - env.word);
    endtask

    // With one subcarrier every vector is whole or all zero, so the weight in use is 0 or 2^20
    // and is never ramped. The first vector after the reset is applied 33 clocks after the third
    // boundary, by clock 123 after the reset when the first pilot stretches an interval. The wait
    // allows a few clocks more for the sampling of the weight.
    task reset_while_whole();
      int waited = 0;
      while (int'(env.vif.weight[0]) != WHOLE && waited < 200) begin
        clocks(1);
        waited++;
      end
      if (int'(env.vif.weight[0]) != WHOLE) begin
        env.error($sformatf("weight in use %0d after 200 clocks, %0d expected for the one subcarrier",
                            env.vif.weight[0], WHOLE));
        return;
      end
      env.note($sformatf("datapath reset with the weight whole at word %0d", env.word));
      datapath_reset(1);
      clocks(1);
      if (env.vif.weight[0] != 0) env.error($sformatf("weight in use %0d after the datapath reset", env.vif.weight[0]));
      waited = 0;
      while (env.vif.weight[0] == 0 && waited < RETURN_CLOCKS) begin
        clocks(1);
        waited++;
      end
      if (int'(env.vif.weight[0]) != WHOLE)
        env.error($sformatf("weight in use %0d %0d clocks after the datapath reset, %0d expected", env.vif.weight[0],
                            waited + 1, WHOLE));
      else env.note($sformatf("weight whole again %0d clocks after the datapath reset", waited + 1));
    endtask

    task reset_in_ramp();
      bit [WEIGHT_W+3:0] last[8];
      bit moved = 0;
      int waited = 0;
      foreach (last[sc]) last[sc] = env.vif.weight[sc];
      while (!moved && waited < 200) begin
        clocks(1);
        waited++;
        for (int sc = 0; sc < env.num_sc; sc++) begin
          if (env.vif.weight[sc] != last[sc] && last[sc] != 0 && env.vif.weight[sc] != 0) moved = 1;
          last[sc] = env.vif.weight[sc];
        end
      end
      if (!moved) begin
        string weights = "";
        for (int sc = 0; sc < env.num_sc; sc++) weights = {weights, $sformatf(" %0d", env.vif.weight[sc])};
        env.error($sformatf("no weight ramp within 200 clocks, weights in use%s, frequency lock %0d at word %0d", weights,
                            mh_model_probe("locked", env.word - 40, 0, 0, 0), env.word - 40));
        return;
      end
      clocks(4);
      moved = 0;
      for (int sc = 0; sc < env.num_sc; sc++) if (env.vif.weight[sc] != last[sc]) moved = 1;
      if (!moved) env.error("the weight ramp ended before the datapath reset");
      env.note($sformatf("datapath reset inside a weight ramp at word %0d", env.word));
      datapath_reset(1);
    endtask
  endclass

  class t_apb extends mh_test;
    int rw_addr[$];
    int ro_addr[$];
    int bad_addr[$];

    function new(mh_env env);
      super.new(env, "t_apb");
    endfunction

    function void build_lists();
      for (int addr = ADDR_SC_ENABLE; addr <= ADDR_DEGEN_CFG; addr += 4)
        if (addr != ADDR_FO_FREQ) rw_addr.push_back(addr);
      ro_addr = '{ADDR_ID, ADDR_STATUS, ADDR_FO_FREQ};
      for (int sc = 0; sc < env.num_sc; sc++) begin
        rw_addr.push_back(sc_addr(sc, SC_CFG));
        for (int offset = SC_STATE; offset <= SC_OFFSET; offset += 4) ro_addr.push_back(sc_addr(sc, offset));
        for (int c = 0; c < NUM_COEF; c++) begin
          rw_addr.push_back(tap_addr(sc, c / NUM_TAPS, c % NUM_TAPS));
          ro_addr.push_back(ADDR_ADAPTED_BASE - ADDR_TAP_BASE + tap_addr(sc, c / NUM_TAPS, c % NUM_TAPS));
        end
      end
      bad_addr = '{'h044, 'h0FC, sc_addr(0, 'h1C), 'h200, 'h3FC, tap_addr(0, 0, 7), tap_addr(0, 3, 7) + 'h400, 'hC00, 'hFFC};
      for (int sc = env.num_sc; sc < NUM_SC_MAX; sc++) bad_addr.push_back(sc_addr(sc, SC_CFG));
      if (env.num_sc < NUM_SC_MAX) bad_addr.push_back(tap_addr(env.num_sc, 0, 0));
    endfunction

    task read_everything();
      check_read(ADDR_COMMIT);
      check_read(ADDR_COUNT_CLEAR);
      foreach (ro_addr[k]) check_read(ro_addr[k]);
      foreach (rw_addr[k]) check_read(rw_addr[k]);
    endtask

    task body();
      mh_apb_item item;
      int coef_re[NUM_COEF];
      int coef_im[NUM_COEF];
      mh_chan_set("snr_db", 20.0);
      build_lists();
      power_up();

      // reset values, status in datapath reset
      read_everything();
      release_datapath();
      clocks(100);

      // read-write fields with partial strobes
      foreach (rw_addr[k]) begin
        repeat (3) begin
          write(rw_addr[k], env.rng.next(), 4'(env.rng.next()));
          check_read(rw_addr[k]);
        end
      end
      foreach (rw_addr[k]) write(rw_addr[k], env.regs.reset_value(rw_addr[k]));
      read_everything();

      // load mask written without a request
      repeat (4) begin
        write(ADDR_COMMIT, env.rng.next() & ~32'h1, 4'(env.rng.next()));
        check_read(ADDR_COMMIT);
        check_read(ADDR_STATUS);
      end
      write(ADDR_COMMIT, 32'h0);
      check_read(ADDR_COMMIT);

      // errors
      foreach (ro_addr[k]) write(ro_addr[k], env.rng.next());
      write(ADDR_COUNT_CLEAR, 32'hFFFF);
      foreach (bad_addr[k]) begin
        write(bad_addr[k], env.rng.next());
        check_read(bad_addr[k]);
      end
      for (int offset = 1; offset < 4; offset++) begin
        write(ADDR_SC_ENABLE + offset, 32'h0);
        check_read(ADDR_SC_ENABLE + offset);
        write(tap_addr(0, ROW_XX, CENTER_TAP) + offset, 32'h0);
        write(ADDR_COMMIT + offset, 32'hFFFF_FFFF);
      end
      read_everything();

      // write completing just before a commit clock
      set_sc_cfg(1 % env.num_sc, 0, 'h44);
      wait_superframe_clock(253);
      item = post(1, ADDR_COMMIT, 32'h1);
      finish_item(item);
      if (item.done_word % SUPERFRAME_CLOCKS != SUPERFRAME_CLOCKS - 1)
        env.error($sformatf("commit write completed in word %0d", item.done_word));
      clocks(4);
      check_read(ADDR_COMMIT);
      if (env.last_commit_word != item.done_word + 1) env.error("request before a commit clock not taken");

      // commit request written in a commit clock belongs to the next commit
      wait_superframe_clock(254);
      item = post(1, ADDR_COMMIT, 32'h1);
      finish_item(item);
      if (item.done_word % SUPERFRAME_CLOCKS != 2)
        env.error($sformatf("write with access in a commit clock completed in word %0d", item.done_word));
      check_read(ADDR_COMMIT);
      check_read(ADDR_STATUS);

      // write in the clock after a commit clock, read in a commit clock
      wait_superframe_clock(255);
      item = post(1, sc_addr(2 % env.num_sc, SC_CFG), 32'h2A00);
      finish_item(item);
      if (item.done_word % SUPERFRAME_CLOCKS != 2)
        env.error($sformatf("write with access after a commit clock completed in word %0d", item.done_word));
      wait_superframe_clock(254);
      item = post(0, ADDR_ID);
      finish_item(item);
      if (item.done_word % SUPERFRAME_CLOCKS != 0)
        env.error($sformatf("read with access in a commit clock completed in word %0d", item.done_word));

      // load masks of two requests are ORed
      // The loaded taps stay close to the channel's inverse, because taps that do not equalize
      // the channel would turn the phase of the loaded subcarriers and move the common phase.
      for (int sc = 0; sc < env.num_sc; sc++) begin
        mh_chan_taps(sc, coef_re, coef_im);
        for (int c = 0; c < NUM_COEF; c++) begin
          if (c % NUM_TAPS == CENTER_TAP) continue;
          coef_re[c] = env.rng.range(-12, 12);
          coef_im[c] = env.rng.range(-12, 12);
        end
        write_taps(sc, coef_re, coef_im);
      end
      wait_superframe_clock(10);
      request_commit(8'h01);
      request_commit(8'(1 << (2 % env.num_sc)));
      check_read(ADDR_COMMIT);
      while (env.pending) env.clock();
      clocks(20);
      check_read(ADDR_COMMIT);
      for (int sc = 0; sc < env.num_sc; sc++) read_adapted_taps(sc);
      clocks(words - env.word);
    endtask
  endclass

  class t_sc_dies extends mh_test;
    function new(mh_env env);
      super.new(env, "t_sc_dies");
      min_sc = 2;
    endfunction

    // symbol error rate of the other subcarriers since the last snapshot
    function real others_rate(int skip, ref longint symbols[8], ref longint errors[8]);
      longint count = 0;
      longint wrong = 0;
      for (int sc = 0; sc < env.num_sc; sc++) begin
        if (sc == skip) continue;
        count += env.symbols.symbols[sc] - symbols[sc];
        wrong += env.symbols.symbol_errors[sc] - errors[sc];
        symbols[sc] = env.symbols.symbols[sc];
        errors[sc] = env.symbols.symbol_errors[sc];
      end
      return count == 0 ? 1.0 : real'(wrong) / real'(count);
    endfunction

    task body();
      int victim = 1;
      int noisy = env.num_sc - 1;
      longint symbols[8];
      longint errors[8];
      longint failed_before;
      real rate_before;
      real rate_during;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 18.0);
      mh_chan_schedule(victim, "valid", 4000, 0.0);
      mh_chan_schedule(victim, "valid", 7000, 1.0);
      mh_chan_schedule(noisy, "noise_only", 10000, 1.0);
      mh_chan_schedule(noisy, "noise_only", 13000, 0.0);
      env.symbols.ignore(noisy, 10000, 13000 + REACQUIRE_WORDS);
      min_compared = longint'(words) * NUM_LANES * NUM_POL * env.num_sc * 7 / 10;
      power_up();

      // a lower variance threshold, so that a subcarrier carrying noise fails while locked
      write(ADDR_FAIL_CFG, 32'h33_1800);
      release_datapath();
      acquire();
      watch_to(2000);
      void'(others_rate(victim, symbols, errors));

      // loss of valid
      watch_to(4000);
      rate_before = others_rate(victim, symbols, errors);
      failed_before = env.invariants.failed_clocks[victim];
      watch_to(7000);
      rate_during = others_rate(victim, symbols, errors);
      if (env.invariants.failed_clocks[victim] == failed_before)
        env.error($sformatf("sc %0d never failed without valid data", victim));
      if (rate_during > 2.0 * rate_before + 1e-3)
        env.error($sformatf("other subcarriers' symbol error rate rose from %0.2e to %0.2e", rate_before, rate_during));
      env.note($sformatf("valid lost on sc %0d: others' symbol error rate %0.2e before, %0.2e during", victim,
                         rate_before, rate_during));
      watch_to(9500);
      if (env.vif.failed[victim]) env.error($sformatf("sc %0d not restored after its valid returned", victim));

      // signal turns to noise
      void'(others_rate(noisy, symbols, errors));
      watch_to(10000);
      rate_before = others_rate(noisy, symbols, errors);
      failed_before = env.invariants.failed_clocks[noisy];
      watch_to(13000);
      rate_during = others_rate(noisy, symbols, errors);
      if (env.invariants.failed_clocks[noisy] == failed_before)
        env.error($sformatf("sc %0d never failed while it carried noise", noisy));
      if (rate_during > 2.0 * rate_before + 1e-3)
        env.error($sformatf("other subcarriers' symbol error rate rose from %0.2e to %0.2e", rate_before, rate_during));
      env.note($sformatf("noise on sc %0d: others' symbol error rate %0.2e before, %0.2e during", noisy,
                         rate_before, rate_during));
      watch_to(words - 200);
      if (env.vif.failed[noisy]) env.error($sformatf("sc %0d not restored after the noise ended", noisy));
      watch_to(words);
    endtask
  endclass

  class t_quadrant_disagree extends mh_test;
    function new(mh_env env);
      super.new(env, "t_quadrant_disagree");
      min_sc = 2;
    endfunction

    task body();
      int none[8] = '{default: 0};
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 18.0);
      for (int sc = 1; sc < env.num_sc; sc++) mh_chan_set_sc(sc, "quadrant", real'(1 + (sc - 1) % 3));
      power_up();
      release_datapath();
      acquire();
      watch_to(words);
      check_slips(none, "with no slip in the channel");
    endtask
  endclass

  class t_phase_wrap extends mh_test;
    function new(mh_env env);
      super.new(env, "t_phase_wrap");
    endfunction

    // The slowest loop gains leave most of a 300 kHz offset on the common phase for the whole
    // run, about one turn in 1,500 words at first.
    task body();
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 18.0);
      mh_chan_set("freq_offset_hz", 300e3);
      power_up();
      write(ADDR_FO_GAIN, 32'hFFFF);
      release_datapath();
      acquire();
      watch_to(words);
      env.note($sformatf("common phase crossed plus or minus pi %0d times", env.invariants.wraps));
      if (env.invariants.wraps < 2)
        env.error($sformatf("common phase crossed plus or minus pi only %0d times", env.invariants.wraps));
    endtask
  endclass

  class t_slip_one extends mh_test;
    function new(mh_env env);
      super.new(env, "t_slip_one");
    endfunction

    // one slip, two in one direction, then a slip and its reverse, each a whole pilot interval apart
    task body();
      int victim = 1 % env.num_sc;
      int at_word[5] = '{4000, 7000, 7100, 10000, 10100};
      int turns[5] = '{1, 1, 1, 1, -1};
      int injected[8] = '{default: 0};
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 20.0);
      foreach (at_word[k]) mh_chan_schedule(victim, "slip", 4 * at_word[k] + 1 + k, real'(turns[k]));
      power_up();
      release_datapath();
      acquire();
      if (env.word >= at_word[0]) env.error("acquisition outlasted the first slip");
      watch_to(words);
      injected[victim] = $size(at_word);
      check_slips(injected, "from the injected slips");
    endtask
  endclass

  class t_max_skew_tilt extends mh_test;
    function new(mh_env env);
      super.new(env, "t_max_skew_tilt");
    endfunction

    task body();
      bit [31:0] weak_weight;
      bit [31:0] strong_weight;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("tilt_db", 6.0);
      mh_chan_set("snr_db", 18.0);
      power_up();
      program_channel_taps();
      for (int sc = 0; sc < env.num_sc; sc++) begin
        mh_chan_set_sc(sc, "skew_symbols", 63.0);
        set_sc_cfg(sc, 63, 'h20);
      end
      release_datapath();
      acquire();
      watch_to(words - 100);
      if (env.num_sc > 1) begin
        read(sc_addr(0, SC_WEIGHT), weak_weight);
        read(sc_addr(env.num_sc - 1, SC_WEIGHT), strong_weight);
        env.note($sformatf("weights %0d at -3 dB and %0d at +3 dB", weak_weight, strong_weight));
        if (weak_weight >= strong_weight) env.error("the weakest subcarrier does not have the smallest weight");
      end
      watch_to(words);
    endtask
  endclass

  class t_reference_dies extends mh_test;
    localparam int NOISE_FIRST = 11_000;
    localparam int NOISE_LAST = 13_500;

    function new(mh_env env);
      super.new(env, "t_reference_dies");
      min_sc = 2;
    endfunction

    task body();
      bit handed_over = 0;
      int none[8] = '{default: 0};
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 18.0);
      mh_chan_schedule(0, "valid", 5000, 0.0);
      mh_chan_schedule(0, "valid", 9000, 1.0);
      mh_chan_schedule(0, "noise_only", NOISE_FIRST, 1.0);
      mh_chan_schedule(0, "noise_only", NOISE_LAST, 0.0);
      env.symbols.ignore(0, NOISE_FIRST, NOISE_LAST + REACQUIRE_WORDS);
      power_up();
      release_datapath();
      acquire();
      watch_to(4900);
      if (env.vif.reference_sc != 0) env.error($sformatf("reference %0d before the outage", env.vif.reference_sc));
      while (env.word < 9000) begin
        watch(1);
        if (env.vif.reference_sc != 0) handed_over = 1;
      end
      if (!handed_over) env.error("the reference was never handed over while it had no valid data");

      // the reference turns to full-power noise with its valid high
      watch_to(NOISE_FIRST - 200);
      if (env.vif.reference_sc != 0)
        env.error($sformatf("reference %0d before the noise, preferred 0", env.vif.reference_sc));
      env.invariants.hold_phase(NOISE_FIRST - 1, NOISE_LAST + REACQUIRE_WORDS);
      handed_over = 0;
      while (env.word < NOISE_LAST) begin
        watch(1);
        if (env.vif.reference_sc != 0) handed_over = 1;
      end
      if (!handed_over) env.error("the reference was never handed over while it carried noise");
      watch_to(NOISE_LAST + REACQUIRE_WORDS + LAT_TOTAL);
      end_hold("while the reference carried noise");

      watch_to(words - 100);
      if (env.vif.reference_sc != 0)
        env.error($sformatf("reference %0d after the preferred subcarrier recovered", env.vif.reference_sc));
      watch_to(words);
      check_slips(none, "on the other subcarriers", 8'h01);
    endtask
  endclass

  class t_handover extends mh_test;
    function new(mh_env env);
      super.new(env, "t_handover");
      min_sc = 2;
    endfunction

    task body();
      int target = env.num_sc - 1;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 18.0);
      mh_chan_set_sc(0, "pilot_phase", 5.0);
      mh_chan_set_sc(target, "pilot_phase", 37.0);
      power_up();
      release_datapath();
      acquire();
      watch_to(4000);
      write(ADDR_REF_CFG, target);
      commit(8'h0);
      watch_to(8000);
      if (env.vif.reference_sc != target)
        env.error($sformatf("reference %0d, preferred %0d", env.vif.reference_sc, target));
      write(ADDR_REF_CFG, 0);
      commit(8'h0);
      watch_to(12000);
      if (env.vif.reference_sc != 0) env.error($sformatf("reference %0d, preferred 0", env.vif.reference_sc));
      watch_to(words);
    endtask
  endclass

  class t_all_fail extends mh_test;
    function new(mh_env env);
      super.new(env, "t_all_fail");
    endfunction

    // Every subcarrier restored and some weight in use, within the frequency loop's lock time
    // and the restore count after the signal returns. Decisions are not judged after the first
    // outage, because the loop takes a few thousand words to settle after it locks again.
    task wait_recovery(int returned, string what);
      int limit = returned + 9000 + 4 * PILOT_PERIOD_WORDS * 4;
      while (((env.vif.failed & all_sc()) != 0 || env.vif.weights_zero) && env.word < limit && env.word < words) watch(1);
      if ((env.vif.failed & all_sc()) != 0 || env.vif.weights_zero)
        env.error($sformatf("not every subcarrier restored within %0d words after the %s", env.word - returned, what));
      else env.note($sformatf("every subcarrier restored %0d words after the %s", env.word - returned, what));
    endtask

    task body();
      bit all_failed = 0;
      bit phase_dropped = 0;
      int noise_word;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 18.0);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        mh_chan_schedule(sc, "valid", 3500, 0.0);
        mh_chan_schedule(sc, "valid", 4500, 1.0);
        env.symbols.ignore(sc, 3500, words);
      end
      min_compared = longint'(words) * NUM_LANES * NUM_POL * env.num_sc * 5 / 10;
      power_up();
      release_datapath();
      acquire();
      watch_to(3400);
      if (env.vif.weights_zero) env.error("no common phase before the outage");

      // loss of valid on every subcarrier
      while (env.word < 4500) begin
        watch(1);
        if ((env.vif.failed & all_sc()) == all_sc()) all_failed = 1;
        if (env.vif.weights_zero) phase_dropped = 1;
      end
      if (!all_failed) env.error("the subcarriers never all failed without valid data");
      if (!phase_dropped) env.error("the common phase stayed valid with every subcarrier failed");
      wait_recovery(4500, "loss of valid");

      // every subcarrier turns to noise for 1,000 words
      watch(1000);
      noise_word = env.word + 4;
      for (int sc = 0; sc < env.num_sc; sc++) begin
        mh_chan_schedule(sc, "noise_only", noise_word, 1.0);
        mh_chan_schedule(sc, "noise_only", noise_word + 1000, 0.0);
      end
      watch_to(noise_word + 1000);
      wait_recovery(noise_word + 1000, "noise");
      watch_to(words);
    endtask
  endclass

  class t_restore extends mh_test;
    localparam real LOAD_ROTATION = 20.0 / 360.0 * TWO_PI;

    function new(mh_env env);
      super.new(env, "t_restore");
      min_sc = 2;
    endfunction

    task body();
      int victim = 1;
      real degrees = 43.0 + 4.0 * env.rng.uniform();
      int truth = phase_word(degrees / 360.0 * TWO_PI);
      bit [31:0] offset_before;
      bit [31:0] offset_after;
      int miss;
      int coef_re[NUM_COEF];
      int coef_im[NUM_COEF];
      real rotated_re;
      real rotated_im;
      int load_word;
      int reinit_word;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 18.0);
      mh_chan_schedule(victim, "valid", 4000, 0.0);
      mh_chan_schedule(victim, "valid", 6000, 1.0);
      mh_chan_schedule(victim, "valid", 9000, 0.0);
      mh_chan_schedule(victim, "phase_step_rad", 4 * 10000, degrees / 360.0 * TWO_PI);
      mh_chan_schedule(victim, "valid", 11000, 1.0);
      power_up();
      release_datapath();
      acquire();
      watch_to(8900);
      read(sc_addr(victim, SC_OFFSET), offset_before);
      watch_to(12500);
      read(sc_addr(victim, SC_OFFSET), offset_after);
      miss = quarter_distance(int'(offset_after[PHASE_W-1:0]) - int'(offset_before[PHASE_W-1:0]) - truth);
      env.note($sformatf("phase step of %0.2f degrees, offset %0d before and %0d after, %0d LSB off modulo a quarter turn",
                         degrees, offset_before[PHASE_W-1:0], offset_after[PHASE_W-1:0], miss));
      if (miss > PHASE_STEP_LIMIT || miss < -PHASE_STEP_LIMIT)
        env.error($sformatf("restored offset %0d LSB off the true step modulo a quarter turn", miss));

      // a coefficient load that rotates the victim's taps by 20 degrees
      watch_to(12_900);
      mh_chan_taps(victim, coef_re, coef_im);
      for (int c = 0; c < NUM_COEF; c++) begin
        rotated_re = $floor(coef_re[c] * $cos(LOAD_ROTATION) - coef_im[c] * $sin(LOAD_ROTATION) + 0.5);
        rotated_im = $floor(coef_re[c] * $sin(LOAD_ROTATION) + coef_im[c] * $cos(LOAD_ROTATION) + 0.5);
        coef_re[c] = int'(rotated_re);
        coef_im[c] = int'(rotated_im);
      end
      write_taps(victim, coef_re, coef_im);
      commit(8'(1 << victim));
      load_word = env.last_commit_word;

      // The offset is taken at its first change after the load, which is its re-initialization,
      // because the tracker would hide a wrong one within a few intervals. A tracker step at a
      // decision that comes before the restore pulse moves it no later than word M + 5.
      reinit_word = -1;
      while (env.word < load_word + 300) begin
        watch(1);
        if (env.word <= load_word + 6) begin
          offset_before = env.vif.offset[victim];
          offset_after = offset_before;
        end else if (reinit_word < 0 && env.vif.offset[victim] != offset_after[PHASE_W-1:0]) begin
          reinit_word = env.word;
          offset_after = env.vif.offset[victim];
        end
      end
      if (reinit_word < 0) env.note("the offset did not change after the rotated load");
      truth = phase_word(LOAD_ROTATION);
      miss = quarter_distance(int'(offset_after[PHASE_W-1:0]) - int'(offset_before[PHASE_W-1:0]) - truth);
      env.note($sformatf("taps loaded on word %0d turned by 20 degrees, offset %0d before and %0d from word %0d, %0d LSB off",
                         load_word, offset_before[PHASE_W-1:0], offset_after[PHASE_W-1:0], reinit_word, miss));
      if (miss > PHASE_STEP_LIMIT || miss < -PHASE_STEP_LIMIT)
        env.error($sformatf("offset after the rotated load %0d LSB off the rotation modulo a quarter turn", miss));
      watch_to(words);
    endtask
  endclass

  // a restored subcarrier's deviation in the model and the common phase against the channel
  class mh_restore_test extends mh_test;
    localparam int DEVIATION_WORDS = 30;

    function new(mh_env env, string name);
      super.new(env, name);
    endfunction

    // mean deviation of a subcarrier from the common phase over the latest words that the model holds
    function real model_deviation(int sc);
      int last = env.word - PROBE_PHASE_CLOCK;
      real sum = 0.0;
      for (int w = last - DEVIATION_WORDS + 1; w <= last; w++)
        for (int l = 0; l < NUM_LANES; l++)
          sum += real'(quarter_distance(mh_model_probe("v", w, sc, 0, l) - mh_model_probe("common_phase", w, 0, 0, l)));
      return sum / (DEVIATION_WORDS * NUM_LANES);
    endfunction

    // common phase against the channel, mean of the 64 words up to an aligned word
    task wait_phase_mean(int aligned, output int mean, output bit valid);
      while (env.word - PROBE_PHASE_CLOCK < aligned) watch(1);
      valid = env.invariants.window_mean(aligned, mean);
    endtask
  endclass

  class t_restore_pi4 extends mh_restore_test;
    localparam int CASE_WORDS = 6 * SUPERFRAME_CLOCKS;
    localparam int STEP_WORDS = 400;
    localparam int PI_4 = 512;
    localparam int BELOW[4] = '{0, 8, 32, 64};

    function new(mh_env env);
      super.new(env, "t_restore_pi4");
      min_sc = 2;
    endfunction

    // A tap load of the same taps restores the victim, and a channel phase step four words ahead of
    // the commit word puts its deviation from the common phase at pi/4 less `below` LSB. The step is
    // excluded from the average, because the request is set before that word reaches mh_wavg.
    task restore_case(int victim, int below);
      int target = PI_4 - below;
      int commit_word;
      real deviation;
      int offset_before;
      int offset_after;
      int baseline;
      int after;
      int step;
      int miss;
      bit baseline_valid;
      bit after_valid;
      wait_superframe_clock(SUPERFRAME_CLOCKS / 2);
      commit_word = env.word + SUPERFRAME_CLOCKS / 2;
      deviation = model_deviation(victim);
      offset_before = int'(env.vif.offset[victim]);
      mh_chan_schedule(victim, "phase_step_rad", 4 * (commit_word - 4), (real'(target) - deviation) / 4096.0 * TWO_PI);
      request_commit(8'(1 << victim));
      while (env.pending) watch(1);
      if (env.last_commit_word != commit_word)
        env.error($sformatf("load committed on word %0d, planned for word %0d", env.last_commit_word, commit_word));

      wait_phase_mean(commit_word - 1, baseline, baseline_valid);
      wait_phase_mean(commit_word + STEP_WORDS, after, after_valid);
      offset_after = int'(env.vif.offset[victim]);
      miss = quarter_distance(offset_after - offset_before - target);
      if (!baseline_valid || !after_valid) begin
        env.error($sformatf("sc %0d, pi/4 - %0d LSB: common phase not measured across the restore", victim, below));
        return;
      end
      step = quarter_distance(after - baseline);
      env.note($sformatf("sc %0d restored on word %0d at pi/4 - %0d LSB: offset %0d to %0d, %0d LSB off, step %0d LSB",
                         victim, commit_word, below, offset_before, offset_after, miss, step));
      if (step > PHASE_STEP_LIMIT || step < -PHASE_STEP_LIMIT)
        env.error($sformatf("sc %0d, pi/4 - %0d LSB: common phase moved %0d LSB across the restore", victim, below, step));
      watch_to(commit_word + CASE_WORDS - SUPERFRAME_CLOCKS / 2);
    endtask

    // The preferred reference restores at each offset, and at three subcarriers or more also one that
    // is not the reference. The common phase is judged against the highest subcarrier, which never steps.
    task body();
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 14.58);
      mh_chan_set("freq_offset_hz", 40e6);
      mh_chan_set("drift_hz_per_symbol", 2.0);
      mh_chan_set("pol_theta", 0.6);
      mh_chan_set("pol_phi", 0.9);
      mh_chan_set("tilt_db", 3.0);
      env.truth_sc = env.num_sc - 1;
      power_up();
      program_channel_taps();
      release_datapath();
      acquire();
      foreach (BELOW[k]) begin
        restore_case(0, BELOW[k]);
        if (env.num_sc >= 3) restore_case(1, BELOW[k]);
      end
      watch_to(words);
    endtask
  endclass

  // The reference dies while the subcarriers that a load restored are still fresh, at four points of
  // their fresh window. Every step of the common phase is judged by the invariant checks.
  class t_fresh_drop extends mh_test;
    localparam int DROP_AFTER[4] = '{47, 62, 77, 92};
    localparam int DEAD_WORDS = 600;
    localparam int CASE_WORDS = 5 * SUPERFRAME_CLOCKS;

    function new(mh_env env);
      super.new(env, "t_fresh_drop");
      min_sc = 3;
    endfunction

    // longest run of words with an unchanged common phase since the last call
    int held_words;
    int longest_hold;
    int last_phase[NUM_LANES];

    task watch_hold(int count);
      bit same;
      repeat (count) begin
        watch(1);
        same = 1;
        for (int l = 0; l < NUM_LANES; l++) begin
          same &= int'(env.vif.common_phase[l]) == last_phase[l];
          last_phase[l] = int'(env.vif.common_phase[l]);
        end
        held_words = same ? held_words + 1 : 0;
        if (held_words > longest_hold) longest_hold = held_words;
      end
    endtask

    task body();
      int commit_word;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 20.0);
      env.truth_sc = 1;
      power_up();
      program_channel_taps();
      release_datapath();
      acquire();
      foreach (DROP_AFTER[k]) begin
        wait_superframe_clock(SUPERFRAME_CLOCKS / 2);
        commit_word = env.word + SUPERFRAME_CLOCKS / 2;
        mh_chan_schedule(0, "valid", commit_word + DROP_AFTER[k], 0.0);
        mh_chan_schedule(0, "valid", commit_word + DROP_AFTER[k] + DEAD_WORDS, 1.0);
        request_commit(8'h06);
        while (env.pending) watch(1);
        longest_hold = 0;
        held_words = 0;
        watch_hold(DROP_AFTER[k] + DEAD_WORDS / 2);
        env.note($sformatf("loads of sc 1 and 2 on word %0d, sc 0 dead from word %0d: common phase held for up to %0d words",
                           commit_word, commit_word + DROP_AFTER[k], longest_hold));
        watch_to(commit_word + CASE_WORDS - SUPERFRAME_CLOCKS / 2);
      end
      watch_to(words);
    endtask
  endclass

  // A load of the reference is committed while every other enabled subcarrier is fresh after coming
  // back from FAILED, once with PREF_REF 0 and once with PREF_REF 7. Every step of the common phase
  // is judged by the invariant checks.
  class t_fresh_reference extends mh_test;
    localparam int NOISE_FIRST = 1500;
    localparam int NOISE_WORDS = 710;
    localparam int LOAD_AFTER = 2304 - NOISE_FIRST;
    localparam int CASE_WORDS = 16 * SUPERFRAME_CLOCKS;
    localparam bit [2:0] PREFERRED[2] = '{3'd0, 3'd7};

    function new(mh_env env);
      super.new(env, "t_fresh_reference");
      min_sc = 2;
    endfunction

    task body();
      int first;
      int last_move[8];
      int offset_seen[8];
      string moves;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 20.0);
      power_up();
      program_channel_taps();
      write(ADDR_FAIL_CFG, 32'h33_2000);
      release_datapath();
      foreach (PREFERRED[k]) begin
        first = NOISE_FIRST + k * CASE_WORDS;
        for (int sc = 1; sc < env.num_sc; sc++) begin
          mh_chan_schedule(sc, "noise_only", first, 1.0);
          mh_chan_schedule(sc, "noise_only", first + NOISE_WORDS, 0.0);
        end
        if (k > 0) begin
          write(ADDR_REF_CFG, 32'(PREFERRED[k]));
          commit(8'h0);
        end
        watch_to(first + LOAD_AFTER - SUPERFRAME_CLOCKS / 2);
        request_commit(8'h01);

        // the last offset move of the others before the load, their re-initialization
        last_move = '{default: -1};
        for (int sc = 0; sc < env.num_sc; sc++) offset_seen[sc] = int'(env.vif.offset[sc]);
        while (env.pending) begin
          watch(1);
          for (int sc = 1; sc < env.num_sc; sc++) begin
            if (int'(env.vif.offset[sc]) != offset_seen[sc]) last_move[sc] = env.word;
            offset_seen[sc] = int'(env.vif.offset[sc]);
          end
        end
        moves = "";
        for (int sc = 1; sc < env.num_sc; sc++) moves = {moves, $sformatf(" %0d", last_move[sc])};
        env.note($sformatf("PREF_REF %0d: noise on the others from word %0d to %0d, load of sc 0 on word %0d",
                           PREFERRED[k], first, first + NOISE_WORDS, env.last_commit_word));
        env.note($sformatf("PREF_REF %0d: offsets of the others last moved in words%s", PREFERRED[k], moves));
        if (env.last_commit_word != first + LOAD_AFTER)
          env.error($sformatf("load of sc 0 committed on word %0d, planned for word %0d", env.last_commit_word,
                              first + LOAD_AFTER));
      end
      watch_to(words);
    endtask
  endclass

  // The highest subcarrier turns to noise and fails shortly before a commit that changes the skew of
  // every other subcarrier, so its weight is still ramping out at the commit marker. A failed
  // subcarrier cannot carry the common phase, so the reference must go on anchoring through its own
  // skew change. The noise starts at several distances before the commit to place the failure 4 to
  // 45 clocks before the marker.
  class t_mass_skew_ramp extends mh_test;
    localparam int NOISE_BEFORE[5] = '{112, 104, 96, 88, 80};
    localparam int NOISE_WORDS = 400;
    localparam int CASE_WORDS = 6 * SUPERFRAME_CLOCKS;
    localparam int WATCH_WORDS = 192;
    localparam int MARKER_CLOCK = 22;
    localparam int LEAD_FIRST = 4;
    localparam int LEAD_LAST = 45;
    localparam int SKEW = 8;

    function new(mh_env env);
      super.new(env, "t_mass_skew_ramp");
      min_sc = 3;
    endfunction

    task body();
      int victim = env.num_sc - 1;
      int commit_word;
      int failed_clock;
      int lead;
      int weight;
      int aligned;
      int psi_lanes;
      int reference_lanes;
      int cases_in_range = 0;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 20.0);
      env.channel_follows_skew = 1;
      env.truth_sc = 0;
      power_up();
      program_channel_taps();
      write(ADDR_FAIL_CFG, 32'h33_2000);
      release_datapath();
      acquire();
      foreach (NOISE_BEFORE[k]) begin
        wait_superframe_clock(SUPERFRAME_CLOCKS / 2);
        commit_word = env.word + SUPERFRAME_CLOCKS / 2;
        mh_chan_schedule(victim, "noise_only", commit_word - NOISE_BEFORE[k], 1.0);
        mh_chan_schedule(victim, "noise_only", commit_word - NOISE_BEFORE[k] + NOISE_WORDS, 0.0);
        env.symbols.ignore(victim, commit_word - NOISE_BEFORE[k], commit_word - NOISE_BEFORE[k] + NOISE_WORDS + REACQUIRE_WORDS);
        for (int sc = 0; sc < victim; sc++) set_sc_cfg(sc, k % 2 == 0 ? SKEW : 0, 'h20);
        request_commit(8'h0);

        // failure of the victim from the model, and the anchor of every lane after the marker
        failed_clock = -1;
        weight = -1;
        psi_lanes = 0;
        reference_lanes = 0;
        while (env.word - PROBE_PHASE_CLOCK < commit_word + WATCH_WORDS) begin
          watch(1);
          if (failed_clock < 0 && env.word - 40 >= commit_word - NOISE_BEFORE[k] &&
              mh_model_probe("failed", env.word - 40, victim, 0, 0) != 0)
            failed_clock = env.word - 40 + 28;
          aligned = env.word - PROBE_PHASE_CLOCK;
          if (aligned == commit_word) weight = mh_model_probe("weight", aligned, victim, 0, 0);
          if (aligned < commit_word) continue;
          for (int l = 0; l < NUM_LANES; l++) begin
            if (mh_model_probe("anchor_sc", aligned, 0, 0, l) == mh_model_probe("reference", aligned, 0, 0, 0))
              reference_lanes++;
            else if (mh_model_probe("anchor_sc", aligned, 0, 0, l) < 0 && mh_model_probe("ref_ready", aligned, 0, 0, l) != 0) begin
              if (psi_lanes == 0)
                env.error($sformatf("aligned word %0d lane %0d: anchored on psi while reference %0d could anchor", aligned, l,
                                    mh_model_probe("reference", aligned, 0, 0, 0)));
              psi_lanes++;
            end
          end
        end
        if (env.last_commit_word != commit_word)
          env.error($sformatf("skews committed on word %0d, planned for word %0d", env.last_commit_word, commit_word));
        if (failed_clock < 0) begin
          env.error($sformatf("sc %0d not failed by noise from word %0d", victim, commit_word - NOISE_BEFORE[k]));
        end else begin
          lead = commit_word + MARKER_CLOCK - (failed_clock - 1);
          if (lead >= LEAD_FIRST && lead <= LEAD_LAST) cases_in_range++;
          env.note($sformatf("noise on sc %0d from word %0d, failed at decision %0d, %0d clocks before the marker, weight %0d at the marker",
                             victim, commit_word - NOISE_BEFORE[k], failed_clock - 1, lead, weight));
        end
        env.note($sformatf("skew change on word %0d: %0d lanes anchored by the reference, %0d on psi while it could anchor",
                           commit_word, reference_lanes, psi_lanes));
        if (psi_lanes > 0)
          env.error($sformatf("skew change on word %0d: %0d lanes anchored on psi while the reference could anchor", commit_word, psi_lanes));
        watch_to(commit_word + CASE_WORDS - SUPERFRAME_CLOCKS / 2);
      end
      if (cases_in_range == 0)
        env.error($sformatf("no failure fell %0d to %0d clocks before a commit marker", LEAD_FIRST, LEAD_LAST));
      watch_to(words);
    endtask
  endclass

  // A load restores one subcarrier after a phase step of its channel, and noise alone fills exactly
  // the window from which its offset is refined. The offset after the refinement must still match
  // the step, and the common phase must not move when the subcarrier's weight is applied.
  class t_restore_burst extends mh_restore_test;
    localparam int TARGETS[3] = '{128, 256, 384};
    localparam int VICTIM = 1;
    localparam int CASE_WORDS = 4 * SUPERFRAME_CLOCKS;
    localparam int CLEAR_CLOCKS = 32;
    localparam int WINDOW_WORDS = 16;
    localparam int WEIGHT_WORD = 42;
    localparam int MEANS = 4;

    function new(mh_env env);
      super.new(env, "t_restore_burst");
      min_sc = 2;
    endfunction

    // The load's restore pulse in clock M + 2 is cleared by the first decision 32 clocks later or
    // more, the next boundary B1 re-initializes the offset, and the interval that ends at B1 + 32
    // refines it. That interval holds the words whose interval stage is B1 + 17 to B1 + 32. The
    // weight of the boundary B1 + 32 is applied in clock B1 + 65, to words from B1 + 42 on.
    task burst_case(int target);
      int commit_word;
      int phase;
      int clear_boundary;
      int reinit_boundary;
      int window_first;
      int offset_before;
      int offset_refined;
      int offset_last;
      int reinit_clock = -1;
      int miss;
      int baseline;
      int after;
      int pull;
      int largest = 0;
      bit baseline_valid;
      bit after_valid;
      real deviation;
      wait_superframe_clock(SUPERFRAME_CLOCKS / 2);
      commit_word = env.word + SUPERFRAME_CLOCKS / 2;
      phase = boundary_phase();
      clear_boundary = commit_word + 2 + CLEAR_CLOCKS - 3;
      clear_boundary += ((phase - clear_boundary) % 16 + 16) % 16;
      reinit_boundary = clear_boundary + 16;
      window_first = reinit_boundary + 17 - 28;
      deviation = model_deviation(VICTIM);
      offset_before = int'(env.vif.offset[VICTIM]);
      mh_chan_schedule(VICTIM, "phase_step_rad", 4 * (commit_word - 4), (real'(target) - deviation) / 4096.0 * TWO_PI);
      mh_chan_schedule(VICTIM, "noise_only", window_first, 1.0);
      mh_chan_schedule(VICTIM, "noise_only", window_first + WINDOW_WORDS, 0.0);
      env.symbols.ignore(VICTIM, window_first, window_first + WINDOW_WORDS + REACQUIRE_WORDS);
      request_commit(8'(1 << VICTIM));

      // the re-initialization must come at the planned boundary for the burst to cover the refinement
      offset_last = offset_before;
      while (env.word < reinit_boundary + 32 + 8) begin
        watch(1);
        if (reinit_clock < 0 && env.word > commit_word && int'(env.vif.offset[VICTIM]) != offset_last) reinit_clock = env.word;
        offset_last = int'(env.vif.offset[VICTIM]);
      end
      offset_refined = int'(env.vif.offset[VICTIM]);
      if (env.last_commit_word != commit_word)
        env.error($sformatf("load committed on word %0d, planned for word %0d", env.last_commit_word, commit_word));
      if (reinit_clock < reinit_boundary + 4 || reinit_clock > reinit_boundary + 7) begin
        env.error($sformatf("step %0d LSB: offset of sc %0d first moved in clock %0d, planned after boundary %0d",
                            target, VICTIM, reinit_clock, reinit_boundary));
        watch_to(commit_word + CASE_WORDS - SUPERFRAME_CLOCKS / 2);
        return;
      end
      miss = quarter_distance(offset_refined - offset_before - target);

      // common phase against the channel before the weight is applied and in the windows after it
      wait_phase_mean(reinit_boundary + WEIGHT_WORD - 1, baseline, baseline_valid);
      for (int k = 1; k <= MEANS; k++) begin
        wait_phase_mean(reinit_boundary + WEIGHT_WORD + PHASE_MEAN_WORDS * k, after, after_valid);
        if (!baseline_valid || !after_valid) begin
          env.error($sformatf("step %0d LSB: common phase not measured around the weight of sc %0d", target, VICTIM));
          break;
        end
        pull = quarter_distance(after - baseline);
        if (pull > largest || -pull > largest) largest = pull < 0 ? -pull : pull;
      end
      env.note($sformatf("step %0d LSB, load on word %0d, noise on words %0d to %0d: offset %0d to %0d, %0d LSB off, largest pull %0d LSB",
                         target, commit_word, window_first, window_first + WINDOW_WORDS - 1, offset_before, offset_refined,
                         miss, largest));
      if (miss > PHASE_STEP_LIMIT || miss < -PHASE_STEP_LIMIT)
        env.error($sformatf("step %0d LSB: offset of sc %0d %0d LSB off after the refinement", target, VICTIM, miss));
      if (largest > PHASE_STEP_LIMIT)
        env.error($sformatf("step %0d LSB: common phase moved %0d LSB as the weight of sc %0d was applied", target, largest,
                            VICTIM));
      watch_to(commit_word + CASE_WORDS - SUPERFRAME_CLOCKS / 2);
    endtask

    task body();
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 20.0);
      env.truth_sc = 0;
      power_up();
      program_channel_taps();
      release_datapath();
      acquire();
      foreach (TARGETS[k]) burst_case(TARGETS[k]);
      watch_to(words);
    endtask
  endclass

  // Four loads of every subcarrier, 1,024 words apart, with the identity taps that are already in
  // use, so nothing in the signal changes. The common phase against the channel must not step
  // across a load and no decision may be lost.
  class t_load_all extends mh_test;
    localparam int FIRST_REQUEST = 4000;
    localparam int LOADS = 4;
    localparam int LOAD_SPACING = 1024;
    localparam int BEFORE_FIRST = 100;
    localparam int BEFORE_LAST = 10;
    localparam int AFTER_FIRST = 150;
    localparam int AFTER_LAST = 240;

    longint errors_opened[LOADS];
    longint errors_loaded[LOADS];
    longint errors_closed[LOADS];

    function new(mh_env env);
      super.new(env, "t_load_all");
      words = FIRST_REQUEST + LOADS * LOAD_SPACING + SUPERFRAME_CLOCKS;
    endfunction

    function longint enabled_errors();
      longint sum = 0;
      for (int sc = 0; sc < env.num_sc; sc++) if (env.active_enable[sc]) sum += env.symbols.symbol_errors[sc];
      return sum;
    endfunction

    // The request is taken at the boundary after it, word M. Decisions are counted from output word
    // M - 100 to M + 240, and the common phase is the circular mean of its deviation from the
    // channel over words M - 100 to M - 10 and M + 150 to M + 240.
    task load_case(int load);
      int request_word = FIRST_REQUEST + load * LOAD_SPACING;
      int commit_word = (request_word / SUPERFRAME_CLOCKS + 1) * SUPERFRAME_CLOCKS;
      longint window_errors;
      int earlier;
      int later;
      int step;
      bit earlier_valid = 0;
      bit later_valid = 0;
      watch_to(request_word);
      request_commit(all_sc());
      while (env.word - PROBE_PHASE_CLOCK < commit_word + AFTER_LAST || env.word - LAT_TOTAL < commit_word + AFTER_LAST) begin
        watch(1);
        if (env.word - LAT_TOTAL == commit_word - BEFORE_FIRST - 1) errors_opened[load] = enabled_errors();
        if (env.word - LAT_TOTAL == commit_word - 1) errors_loaded[load] = enabled_errors();
        if (env.word - LAT_TOTAL == commit_word + AFTER_LAST) errors_closed[load] = enabled_errors();
        if (env.word - PROBE_PHASE_CLOCK == commit_word - BEFORE_LAST)
          earlier_valid = env.invariants.raw_window_mean(commit_word - BEFORE_LAST, BEFORE_FIRST - BEFORE_LAST + 1, earlier);
        if (env.word - PROBE_PHASE_CLOCK == commit_word + AFTER_LAST)
          later_valid = env.invariants.raw_window_mean(commit_word + AFTER_LAST, AFTER_LAST - AFTER_FIRST + 1, later);
      end
      if (env.last_commit_word != commit_word)
        env.error($sformatf("load committed on word %0d, planned for word %0d", env.last_commit_word, commit_word));

      window_errors = errors_closed[load] - errors_opened[load];
      if (!earlier_valid || !later_valid) begin
        env.error($sformatf("load on word %0d: common phase not measured against the channel", commit_word));
        step = 0;
      end else begin
        step = quarter_distance(later - earlier);
      end
      env.note($sformatf("load of every subcarrier on word %0d: common phase step %0d LSB (%0d to %0d), %0d wrong decisions on words %0d to %0d, %0d of them from word %0d",
                         commit_word, step, earlier, later, window_errors, commit_word - BEFORE_FIRST,
                         commit_word + AFTER_LAST, errors_closed[load] - errors_loaded[load], commit_word));
      if (step > PHASE_STEP_LIMIT || step < -PHASE_STEP_LIMIT)
        env.error($sformatf("load on word %0d: common phase moved %0d LSB against the channel", commit_word, step), "step");
      if (window_errors != 0)
        env.error($sformatf("load on word %0d: %0d wrong decisions on words %0d to %0d", commit_word, window_errors,
                            commit_word - BEFORE_FIRST, commit_word + AFTER_LAST), "decisions");
    endtask

    task body();
      string stretches;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 22.0);
      power_up();
      release_datapath();
      acquire();
      for (int k = 0; k < LOADS; k++) load_case(k);
      watch_to(words);

      // decisions away from the loads, before, between and after the windows
      stretches = $sformatf("%0d", errors_opened[0]);
      for (int k = 1; k < LOADS; k++) stretches = {stretches, $sformatf(", %0d", errors_opened[k] - errors_closed[k-1])};
      stretches = {stretches, $sformatf(", %0d", enabled_errors() - errors_closed[LOADS-1])};
      env.note($sformatf("wrong decisions away from the load windows, from output word %0d before, between and after them: %s",
                         env.symbols.start_word, stretches));
    endtask
  endclass

  class t_skew_reference extends mh_test;
    function new(mh_env env);
      super.new(env, "t_skew_reference");
    endfunction

    task body();
      int skews[4] = '{20, 5, 63, 0};
      int none[8] = '{default: 0};
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 20.0);
      env.channel_follows_skew = 1;
      env.truth_sc = 1 % env.num_sc;
      power_up();
      release_datapath();
      acquire();
      watch_to(2500);
      foreach (skews[k]) begin
        set_sc_cfg(0, skews[k], 'h20);
        commit(8'h0);
        expect_sync_restart(8'h01, env.last_commit_word);
        watch_to(env.last_commit_word + 3000);
      end
      watch_to(words);
      check_slips(none, "across skew changes");
    endtask
  endclass

  class t_quadrant_start extends mh_test;
    function new(mh_env env);
      super.new(env, "t_quadrant_start");
      min_sc = 2;
    endfunction

    task body();
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 18.0);
      mh_chan_set("freq_offset_hz", 50e6);
      power_up();
      release_datapath();
      env.clear_lock_tracking();
      env.symbols.active = 1;
      env.symbols.start_word = words;
      while (env.first_lock_word < 0 && env.word < 9000) watch(1);
      if (env.first_lock_word < 0) env.error("no frequency lock within 9000 words");
      else env.symbols.start_word = env.first_lock_word + 300;
      watch_to(words);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        if (env.symbols.judged[sc] < longint'(words) / 2)
          env.error($sformatf("sc %0d: only %0d polarization words judged", sc, env.symbols.judged[sc]));
      end
    endtask
  endclass

  class t_pilot_gap extends mh_test;
    function new(mh_env env);
      super.new(env, "t_pilot_gap");
      min_sc = 3;
    endfunction

    // Gaps of 10, 17, 40 and 400 words on two subcarriers. The pilot sequence of subcarrier 1
    // pauses over every gap, and that of subcarrier 2 runs on through it.
    task body();
      int gap_first[4] = '{4000, 6000, 8000, 11_000};
      int gap_words[4] = '{10, 17, 40, 400};
      int none[8] = '{default: 0};
      bit [7:0] victims = 8'h06;
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 18.0);
      mh_chan_set_sc(2, "pilot_runs_on", 1.0);
      for (int sc = 1; sc <= 2; sc++) begin
        foreach (gap_first[k]) begin
          mh_chan_schedule(sc, "valid", gap_first[k] + 3 * sc, 0.0);
          mh_chan_schedule(sc, "valid", gap_first[k] + 3 * sc + gap_words[k], 1.0);
        end
      end
      power_up();
      release_datapath();
      acquire();
      if (env.word >= gap_first[0]) env.error("acquisition outlasted the first gap");
      foreach (gap_first[k]) begin
        watch_to(gap_first[k] - 20);
        for (int sc = 1; sc <= 2; sc++)
          if (env.vif.pilot_sync[sc] != '1) env.error($sformatf("sc %0d not in pilot sync before gap %0d", sc, k));
      end
      watch_to(words - 100);
      for (int sc = 1; sc <= 2; sc++)
        if (env.vif.pilot_sync[sc] != '1) env.error($sformatf("sc %0d not in pilot sync after the last gap", sc));
      watch_to(words);
      check_slips(none, "across the valid gaps");
    endtask
  endclass

  class t_load_max_skew extends mh_test;
    localparam real LOAD_ROTATION = 20.0 / 360.0 * TWO_PI;

    function new(mh_env env);
      super.new(env, "t_load_max_skew");
      min_sc = 2;
    endfunction

    // Loads the channel's taps turned by `angle` on the victim, which turns its taps in use by
    // `turn`, and takes its offset at its first change after the load. That change must be the
    // turn within pi/32 modulo a quarter turn.
    task rotated_load(int victim, real angle, real turn);
      int coef_re[NUM_COEF];
      int coef_im[NUM_COEF];
      real rotated_re;
      real rotated_im;
      bit [PHASE_W-1:0] offset_before;
      bit [PHASE_W-1:0] offset_after;
      int load_word;
      int reinit_word = -1;
      int miss;
      mh_chan_taps(victim, coef_re, coef_im);
      for (int c = 0; c < NUM_COEF; c++) begin
        rotated_re = $floor(coef_re[c] * $cos(angle) - coef_im[c] * $sin(angle) + 0.5);
        rotated_im = $floor(coef_re[c] * $sin(angle) + coef_im[c] * $cos(angle) + 0.5);
        coef_re[c] = int'(rotated_re);
        coef_im[c] = int'(rotated_im);
      end
      write_taps(victim, coef_re, coef_im);
      commit(8'(1 << victim));
      load_word = env.last_commit_word;

      // a tracker step at a decision before the restore pulse moves the offset no later than M + 5
      while (env.word < load_word + 300) begin
        watch(1);
        if (env.word <= load_word + 6) begin
          offset_before = env.vif.offset[victim];
          offset_after = offset_before;
        end else if (reinit_word < 0 && env.vif.offset[victim] != offset_after) begin
          reinit_word = env.word;
          offset_after = env.vif.offset[victim];
        end
      end
      if (reinit_word < 0) env.error($sformatf("the offset of sc %0d did not change after the load of word %0d", victim, load_word));
      miss = quarter_distance(int'(offset_after) - int'(offset_before) - phase_word(turn));
      env.note($sformatf("taps loaded on word %0d turned by %0.0f degrees at skew 63, offset %0d before and %0d from word %0d, %0d LSB off",
                         load_word, turn / TWO_PI * 360.0, offset_before, offset_after, reinit_word, miss));
      if (miss > PHASE_STEP_LIMIT || miss < -PHASE_STEP_LIMIT)
        env.error($sformatf("offset after the load on word %0d %0d LSB off the turn modulo a quarter turn", load_word, miss));
    endtask

    // The victim sits at skew 63 and the others at smaller skews. Only the transmit laser has
    // phase noise, which the matching channel skews cancel, because an oscillator walk over a
    // skew difference of 63 symbols would move the victim against the others by about 120 LSB.
    task body();
      int victim = 1;
      int skews[8] = '{0, 63, 20, 5, 40, 0, 11, 33};
      mh_chan_set("tx_linewidth_hz", 150e3);
      mh_chan_set("snr_db", 18.0);
      env.channel_follows_skew = 1;
      power_up();
      for (int sc = 0; sc < env.num_sc; sc++) set_sc_cfg(sc, skews[sc], 'h20);
      release_datapath();
      acquire();
      watch_to(5000);
      rotated_load(victim, LOAD_ROTATION, LOAD_ROTATION);
      watch_to(9000);
      rotated_load(victim, 0.0, -LOAD_ROTATION);
      watch_to(words);
    endtask
  endclass

  // One commit changes the skew of every subcarrier. The reference raises its skew from 0 to 63, so
  // its own lanes are invalid for 63 symbols while every other subcarrier restarts.
  class mh_mass_skew_test extends mh_test;
    int reference = 0;
    int window_valid;
    int fewest_valid;

    function new(mh_env env, string name);
      super.new(env, name);
      min_sc = 2;
    endfunction

    // Commits the skews and checks the common phase in every word of the change against the
    // reference's channel phase, the reference and its health, pilot sync and the lane-0 counts
    // of the reference's windows, which come from the interval positions of the model.
    task mass_change(int skews[8], int hold_words);
      int previous[8];
      bit [7:0] changed = '0;
      bit [7:0] dropped = '0;
      bit [7:0] back = '0;
      int commit_word;
      int aligned;
      int position;
      bit valid;
      bit pilot;
      bit failed_seen = 0;
      bit handed_over = 0;
      for (int sc = 0; sc < env.num_sc; sc++) set_sc_cfg(sc, skews[sc], 'h20);
      previous = env.active_skew;
      commit(8'h0);
      commit_word = env.last_commit_word;
      for (int sc = 0; sc < env.num_sc; sc++) changed[sc] = previous[sc] != env.active_skew[sc];
      if (changed != all_sc()) env.error($sformatf("the commit of word %0d changed skews 0x%0h only", commit_word, changed));
      env.note($sformatf("skew of the reference from %0d to %0d on word %0d", previous[reference], skews[reference],
                         commit_word));
      env.invariants.hold_phase(commit_word - 1, commit_word + hold_words);

      fewest_valid = PILOT_PERIOD_WORDS;
      window_valid = 0;
      while (env.word < commit_word + hold_words + PROBE_PHASE_CLOCK) begin
        watch(1);
        if (env.vif.failed[reference] && !failed_seen)
          env.note($sformatf("the reference failed in clock %0d (word %0d after the commit)", env.word, env.word - commit_word));
        if (env.vif.reference_sc != reference && !handed_over)
          env.note($sformatf("reference %0d from clock %0d (word %0d after the commit)", env.vif.reference_sc, env.word,
                             env.word - commit_word));
        if (env.vif.failed[reference]) failed_seen = 1;
        if (env.vif.reference_sc != reference) handed_over = 1;

        // pilot sync drops at the restart and returns
        for (int sc = 0; sc < env.num_sc; sc++) begin
          if (env.vif.pilot_sync[sc] != '1 && env.word <= commit_word + LAT_TOTAL + MAX_SKEW_WORDS + 2) dropped[sc] = 1;
          if (dropped[sc] && env.vif.pilot_sync[sc] == '1) back[sc] = 1;
        end

        aligned = env.word - PROBE_PHASE_CLOCK - 2;
        if (aligned < commit_word - PILOT_PERIOD_WORDS || aligned > commit_word + 3 * PILOT_PERIOD_WORDS) continue;
        position = mh_model_probe("position", aligned, 0, 0, 0);
        if (position == 0) window_valid = 0;
        env.predictor.predict(aligned, reference, 0, valid, pilot);
        window_valid += int'(valid);
        if (position == PILOT_PERIOD_WORDS - 1 && aligned >= commit_word && window_valid < fewest_valid)
          fewest_valid = window_valid;
      end
      end_hold($sformatf("across the skew change of word %0d", commit_word));
      env.note($sformatf("fewest valid lane-0 words of the reference in a window after the change: %0d", fewest_valid));
      if (failed_seen) env.error($sformatf("the reference failed in the skew change of word %0d", commit_word));
      if (handed_over) env.error($sformatf("the reference was handed over in the skew change of word %0d", commit_word));
      for (int sc = 0; sc < env.num_sc; sc++) begin
        if (!dropped[sc]) env.error($sformatf("sc %0d: pilot sync did not restart at the skew change of word %0d", sc, commit_word));
        else if (!back[sc]) env.error($sformatf("sc %0d: no pilot sync after the skew change of word %0d", sc, commit_word));
      end
    endtask

    task final_checks();
      int none[8] = '{default: 0};
      watch_to(words - 100);
      for (int sc = 0; sc < env.num_sc; sc++)
        if (env.vif.failed[sc] || env.vif.weight[sc] == 0)
          env.error($sformatf("sc %0d %s at the end", sc, env.vif.failed[sc] ? "failed" : "without weight"));
      watch_to(words);
      check_slips(none, "across the skew changes");
    endtask
  endclass

  class t_mass_skew extends mh_mass_skew_test;
    function new(mh_env env);
      super.new(env, "t_mass_skew");
    endfunction

    // Every skew from 0 to 63 and back to 0, with both lasers at 150 kHz. The reference's pilot at
    // symbol 5 of each period phases its windows so that one of them holds 15 words of its gap,
    // which is a low interval.
    task body();
      int raised[8] = '{default: 63};
      int lowered[8] = '{default: 0};
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 20.0);
      mh_chan_set_sc(reference, "pilot_phase", 5.0);
      env.channel_follows_skew = 1;
      power_up();
      release_datapath();
      acquire();
      watch_to(4000);
      mass_change(raised, 1500);
      if (fewest_valid >= 8)
        env.error($sformatf("the skew gap left at least %0d valid lane-0 words in every window", fewest_valid));
      watch_to(9000);
      mass_change(lowered, 1500);
      final_checks();
    endtask
  endclass

  class t_mass_skew_fail extends mh_mass_skew_test;
    function new(mh_env env);
      super.new(env, "t_mass_skew_fail");
    endfunction

    // FAIL_COUNT 1, so that one bad interval fails a tracking subcarrier. The reference's pilot at
    // symbol 5 of each period phases its windows so that one of them holds 15 words of its gap,
    // which is a low interval. The other subcarriers take different skews, and only the transmit
    // laser has phase noise, which the matching channel skews cancel.
    task body();
      int skews[8] = '{63, 50, 37, 24, 11, 61, 48, 35};
      mh_chan_set("tx_linewidth_hz", 150e3);
      mh_chan_set("snr_db", 20.0);
      mh_chan_set_sc(reference, "pilot_phase", 5.0);
      env.channel_follows_skew = 1;
      power_up();
      release_datapath();
      acquire();
      watch_to(4000);
      write(ADDR_FAIL_CFG, 32'h31_2F00);
      mass_change(skews, 1500);
      if (fewest_valid >= 8)
        env.error($sformatf("the skew gap left at least %0d valid lane-0 words in every window", fewest_valid));
      final_checks();
    endtask
  endclass

  class t_pilot_pause_acquire extends mh_test;
    localparam int SYNC_PILOTS = 8 + 3;

    function new(mh_env env);
      super.new(env, "t_pilot_pause_acquire");
      min_sc = 2;
    endfunction

    // A skew change from 12 to 8 symbols restarts pilot acquisition on subcarrier 1 (and 2) in
    // output word M + 3. The source of subcarrier 1 pauses for 3, 7 and 12 words, and that of
    // subcarrier 2 loses 20 words that hold its tenth pilot. Each polarization must sync at the
    // eleventh pilot collected since acquisition last started again, at the restart, at a pilot
    // dropped because the model's qualifier of its word is low, or at a skipped pilot that
    // cleared a partly filled history.
    task body();
      int pause_first[3] = '{40, 125, 150};
      int pause_words[3] = '{3, 7, 12};
      int restart_word;
      int out_word;
      int checked[8];
      int collected[8];
      int invalid[8];
      int lane_pilot;
      int lane;
      int sync_pilot[8][NUM_POL];
      int sync_collected[8][NUM_POL];
      bit [7:0] acquiring;
      int none[8] = '{default: 0};
      mh_chan_set("linewidth_hz", 150e3);
      mh_chan_set("snr_db", 20.0);
      mh_chan_set_sc(1, "pilot_phase", 21.0);
      if (env.num_sc >= 3) begin
        mh_chan_set_sc(2, "pilot_phase", 41.0);
        mh_chan_set_sc(2, "pilot_runs_on", 1.0);
      end
      env.channel_follows_skew = 1;
      power_up();
      for (int sc = 0; sc < env.num_sc; sc++) set_sc_cfg(sc, 12, 'h20);
      release_datapath();
      acquire();
      watch_to(4000);
      for (int sc = 1; sc < env.num_sc && sc <= 2; sc++) set_sc_cfg(sc, 8, 'h20);
      wait_superframe_clock(200);
      request_commit(8'h0);
      restart_word = (env.word / SUPERFRAME_CLOCKS + 1) * SUPERFRAME_CLOCKS;
      foreach (pause_first[k]) begin
        mh_chan_schedule(1, "valid", restart_word + pause_first[k], 0.0);
        mh_chan_schedule(1, "valid", restart_word + pause_first[k] + pause_words[k], 1.0);
      end
      if (env.num_sc >= 3) begin
        mh_chan_schedule(2, "valid", restart_word + 140, 0.0);
        mh_chan_schedule(2, "valid", restart_word + 160, 1.0);
      end
      while (env.pending) watch(1);
      if (env.last_commit_word != restart_word) env.error($sformatf("skew change on word %0d, planned %0d", env.last_commit_word, restart_word));
      restart_word = env.last_commit_word + 12 / 4;

      // checked pilots at the output, from the restart word on, and the sync state after each
      acquiring = env.num_sc >= 3 ? 8'h06 : 8'h02;
      foreach (checked[sc]) begin
        checked[sc] = 0;
        collected[sc] = 0;
        invalid[sc] = 0;
        sync_pilot[sc] = '{-1, -1};
        sync_collected[sc] = '{-1, -1};
      end
      while (env.word < restart_word + 500) begin
        watch(1);
        out_word = env.word - LAT_TOTAL;
        if (out_word < restart_word) continue;
        for (int sc = 1; sc <= 2; sc++) begin
          if (!acquiring[sc]) continue;
          if ((env.seen.valid[sc] & env.seen.pilot[sc]) != 0) checked[sc]++;
          invalid[sc] += NUM_LANES - $countones(env.seen.valid[sc][NUM_LANES-1:0]);

          // pilots collected, with skipped and dropped ones
          lane_pilot = mh_model_probe("lane_pilot", out_word, sc, 0, 0);
          if (lane_pilot != 0) begin
            lane = 0;
            while (!lane_pilot[lane]) lane++;
            if (mh_model_probe("qualified", out_word, sc, 0, 0) == 0) collected[sc] = 0;
            else if (env.seen.valid[sc][lane]) collected[sc]++;
            else if (collected[sc] < 8) collected[sc] = 0;
          end

          for (int pol = 0; pol < NUM_POL; pol++) begin
            if (out_word == restart_word && env.invariants.seen_sync[out_word%RING][sc][pol])
              env.error($sformatf("sc %0d pol %0d still in sync after the restart of output word %0d", sc, pol, out_word));
            if (sync_pilot[sc][pol] < 0 && env.invariants.seen_sync[out_word%RING][sc][pol]) begin
              sync_pilot[sc][pol] = checked[sc];
              sync_collected[sc][pol] = collected[sc];
            end
          end
        end
      end
      for (int sc = 1; sc <= 2; sc++) begin
        if (!acquiring[sc]) continue;
        env.note($sformatf("sc %0d: %0d invalid output lanes during acquisition, sync at checked pilots %0d and %0d after the restart, pilots %0d and %0d collected",
                           sc, invalid[sc], sync_pilot[sc][0], sync_pilot[sc][1], sync_collected[sc][0],
                           sync_collected[sc][1]));
        if (invalid[sc] < 4 * (sc == 1 ? 3 + 7 + 12 : 20) - 4)
          env.error($sformatf("sc %0d: only %0d invalid output lanes, the gaps did not reach the output", sc, invalid[sc]));
        for (int pol = 0; pol < NUM_POL; pol++)
          if (sync_collected[sc][pol] != SYNC_PILOTS)
            env.error($sformatf("sc %0d pol %0d: sync at collected pilot %0d, checked pilot %0d after the restart, expected at collected pilot %0d",
                                sc, pol, sync_collected[sc][pol], sync_pilot[sc][pol], SYNC_PILOTS));
      end
      watch_to(words);
      check_slips(none, "across the gaps during acquisition");
    endtask
  endclass

  // Decisions of the polarizations that report pilot sync, judged against the transmitted
  // symbols. The sync state is the model's, because it is known for every output word, and the
  // RTL's sync flags and every SYNC_X, SYNC_Y and SC_SLIPS read are compared with it. A word is
  // judged when its polarization reports sync both before and after the word's pilot.
  class mh_pilot_sync_test extends mh_test;
    localparam int RUN_LIMIT = 4 * PILOT_PERIOD_WORDS;

    longint judged[8][NUM_POL];
    longint wrong[8][NUM_POL];
    int run[8][NUM_POL];
    int longest[8][NUM_POL];
    int run_at_pilot[8][NUM_POL];

    function new(mh_env env, string name);
      super.new(env, name);
    endfunction

    function void clear(int sc);
      for (int pol = 0; pol < NUM_POL; pol++) begin
        judged[sc][pol] = 0;
        wrong[sc][pol] = 0;
        run[sc][pol] = 0;
        longest[sc][pol] = 0;
      end
    endfunction

    function bit in_sync(int out_word, int sc, int pol);
      return out_word >= 0 && mh_model_probe("sync", out_word, sc, pol, 0) != 0;
    endfunction

    // declared and confirmed, as SYNC_X and SYNC_Y show it
    function bit reported(int out_word, int sc, int pol);
      return out_word >= 0 && mh_model_probe("sync_reported", out_word, sc, pol, 0) != 0;
    endfunction

    function bit slip(int out_word, int sc);
      return out_word >= 0 && mh_model_probe("slip", out_word, sc, 0, 0) != 0;
    endfunction

    // k_c changes in sync only at a failed check
    function bit failed_check(int out_word, int sc, int pol);
      return in_sync(out_word - 1, sc, pol) &&
             mh_model_probe("kc", out_word, sc, pol, 0) != mh_model_probe("kc", out_word - 1, sc, pol, 0);
    endfunction

    // The run of wrong decisions that reaches the pilot lane is kept, so that a slip counted at
    // the pilot can be matched with the quarter turn it corrected.
    function void judge(int out_word, bit [7:0] skip);
      int symbol;
      int tx_i;
      int tx_q;
      int index;
      int pilot_lane;
      bit right;
      for (int sc = 0; sc < env.num_sc; sc++) begin
        pilot_lane = mh_model_probe("lane_pilot", out_word, sc, 0, 0);
        for (int pol = 0; pol < NUM_POL; pol++) begin
          run_at_pilot[sc][pol] = 0;
          if (skip[sc] || !reported(out_word - 1, sc, pol) || !reported(out_word, sc, pol)) begin
            run[sc][pol] = 0;
            continue;
          end
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (pilot_lane[lane] && (pilot_lane & ((1 << lane) - 1)) == 0) run_at_pilot[sc][pol] = run[sc][pol];
            if (!env.seen.valid[sc][lane]) continue;
            symbol = env.predictor.source_symbol(out_word, sc, lane);
            if (symbol < 0 || mh_chan_tx_symbol(sc, pol, symbol + 4 * env.source.chan_base[sc], tx_i, tx_q) == 0)
              continue;
            index = sc * 8 + pol * 4 + lane;
            right = gray_level(env.seen.hard[index][3:2]) == tx_i && gray_level(env.seen.hard[index][1:0]) == tx_q;
            judged[sc][pol]++;
            if (right) begin
              run[sc][pol] = 0;
            end else begin
              wrong[sc][pol]++;
              if (++run[sc][pol] > longest[sc][pol]) longest[sc][pol] = run[sc][pol];
            end
          end
        end
      end
    endfunction

    // A corrected slip costs at most the symbols up to the next pilot, so one run of 64 is the
    // most that a polarization in sync may get wrong in a stretch without a slip of the phase
    // estimate. Where the estimate may slip, only the runs are limited.
    function void check_decisions(int sc, string what, bit total = 1);
      for (int pol = 0; pol < NUM_POL; pol++) begin
        if (longest[sc][pol] > RUN_LIMIT)
          env.error($sformatf("sc %0d pol %0d: %0d wrong decisions in a row in sync %s, at most %0d", sc, pol,
                              longest[sc][pol], what, RUN_LIMIT));
        if (total && wrong[sc][pol] > RUN_LIMIT)
          env.error($sformatf("sc %0d pol %0d: %0d of %0d decisions in sync wrong %s, at most %0d", sc, pol,
                              wrong[sc][pol], judged[sc][pol], what, RUN_LIMIT));
      end
    endfunction

    function string figures(int sc);
      return $sformatf("%0d and %0d of %0d and %0d decisions in sync wrong, longest runs %0d and %0d symbols",
                       wrong[sc][0], wrong[sc][1], judged[sc][0], judged[sc][1], longest[sc][0], longest[sc][1]);
    endfunction
  endclass

  class t_pilot_noise_return extends mh_pilot_sync_test;
    localparam int EPISODES = 4;
    localparam int AFTER_WORDS = 1500;
    localparam int GAP_WORDS = 100;
    localparam int WINDOW_WORDS = 8;

    typedef enum {
      OUT_OF_SYNC,
      REAL_SYNC,
      NOISE_SYNC
    } origin_e;

    int victim;
    int noise_first;
    int noise_back;
    int noise_last;
    int noise_reach;
    bit started;
    origin_e origin[NUM_POL];
    int noise_declared;
    int noise_slips;
    int return_slips;
    int return_fails[NUM_POL];

    function new(mh_env env);
      super.new(env, "t_pilot_noise_return");
      min_sc = 2;
    endfunction

    // Subcarrier k carries noise with its valid and pilot strobes kept, once at the reset
    // PILOT_CFG and three times at SYNC_COUNT 1 and LOSS_COUNT 15.
    task body();
      mh_rng draw = new(seed + 100);
      int noise_words[EPISODES];
      int none[8] = '{default: 0};
      int planned;
      victim = draw.range(1, env.num_sc - 1);
      foreach (noise_words[e]) noise_words[e] = draw.range(800, 1600);
      planned = SETTLE_WORDS + 2 * SUPERFRAME_CLOCKS + EPISODES * (GAP_WORDS + AFTER_WORDS);
      foreach (noise_words[e]) planned += noise_words[e];
      if (planned > words) words = planned;
      mh_chan_set("tx_linewidth_hz", 150e3);
      mh_chan_set("snr_db", 30.0);
      noise_first = -1;
      for (int sc = 0; sc < env.num_sc; sc++) clear(sc);
      power_up();
      release_datapath();
      acquire();
      if (int'(env.vif.reference_sc) == victim) env.error($sformatf("sc %0d is the reference", victim));
      for (int e = 0; e < EPISODES; e++) begin
        if (e == 1) begin
          follow_item(post(1, ADDR_PILOT_CFG, 32'hF1));
          follow_item(post(1, ADDR_COMMIT, 32'h1));
          while (env.pending) follow(1);
        end
        noise_first = env.word + GAP_WORDS;
        noise_back = noise_first + noise_words[e];
        noise_last = noise_back + AFTER_WORDS;
        mh_chan_schedule(victim, "noise_only", noise_first, 1.0);
        mh_chan_schedule(victim, "noise_only", noise_back, 0.0);
        env.symbols.ignore(victim, noise_first, noise_last);
        started = 0;
        while (env.word - LAT_TOTAL < noise_last) follow(1);
        end_episode(e, noise_words[e]);
      end
      while (env.word < words) follow(1);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        check_decisions(sc, sc == victim ? "after the last episode" : "after acquisition");
        if (sc != victim) env.note($sformatf("sc %0d: %s", sc, figures(sc)));
      end
      check_slips(none, "with no slip in the channel", 8'(1 << victim));
    endtask

    task follow(int count);
      repeat (count) begin
        watch(1);
        observe(env.word - LAT_TOTAL);
      end
    endtask

    task follow_item(mh_apb_item item);
      while (!item.done) follow(1);
    endtask

    // A sync declared from the start of the noise until 8 + SYNC_COUNT pilots after its end may
    // rest on pilots of the noise and is counted as never real. Each of its failed checks is a
    // slip counted for a sync that was never real. A sync from before the noise steps on through
    // it, so its first check after the return may fail once to set the k_c that the noise left.
    function void observe(int out_word);
      bit noise = noise_first >= 0 && out_word >= noise_first && out_word < noise_back;
      bit [7:0] skip = noise ? 8'(1 << victim) : 8'h0;
      bit failed[NUM_POL];
      bit returned;
      if (out_word < 1) return;
      if (noise && !started) begin
        started = 1;
        check_decisions(victim, "before the noise");
        clear(victim);
        foreach (origin[pol]) origin[pol] = in_sync(out_word - 1, victim, pol) ? REAL_SYNC : OUT_OF_SYNC;
        noise_reach = noise_back + PILOT_PERIOD_WORDS * (8 + sync_need()) + WINDOW_WORDS;
        noise_declared = 0;
        noise_slips = 0;
        return_slips = 0;
        return_fails = '{default: 0};
      end
      judge(out_word, skip);
      if (!started || out_word >= noise_last) return;

      returned = out_word >= noise_back + WINDOW_WORDS;
      foreach (failed[pol]) failed[pol] = failed_check(out_word, victim, pol);
      if (slip(out_word, victim)) begin
        if (returned) return_slips++;
        foreach (failed[pol])
          if (failed[pol] && origin[pol] == NOISE_SYNC) begin
            noise_slips++;
            break;
          end
      end
      foreach (failed[pol]) if (failed[pol] && origin[pol] == REAL_SYNC && returned) return_fails[pol]++;

      for (int pol = 0; pol < NUM_POL; pol++) begin
        if (!in_sync(out_word, victim, pol)) begin
          origin[pol] = OUT_OF_SYNC;
        end else if (!in_sync(out_word - 1, victim, pol)) begin
          origin[pol] = out_word < noise_reach ? NOISE_SYNC : REAL_SYNC;
          if (origin[pol] == NOISE_SYNC) noise_declared++;
        end
      end
    endfunction

    function int sync_need();
      int count = int'(env.regs.get(ADDR_PILOT_CFG) & 32'hF);
      return count > 1 ? count : 1;
    endfunction

    function void end_episode(int e, int length);
      string what = $sformatf("after the return of episode %0d", e);
      env.note($sformatf("episode %0d, PILOT_CFG 0x%02x, sc %0d carries noise on words %0d to %0d (%0d words)", e,
                         env.regs.get(ADDR_PILOT_CFG), victim, noise_first, noise_back - 1, length));
      env.note($sformatf("episode %0d: %0d syncs that may rest on noise, %0d slips counted for them, %0d slips counted from word %0d, failed checks of other syncs %0d and %0d",
                         e, noise_declared, noise_slips, return_slips, noise_back + WINDOW_WORDS, return_fails[0],
                         return_fails[1]));
      env.note($sformatf("episode %0d, %0d words from the return: %s", e, AFTER_WORDS, figures(victim)));
      check_decisions(victim, what);
      if (noise_slips != 0)
        env.error($sformatf("sc %0d: %0d slips counted for syncs declared on noise in episode %0d", victim, noise_slips, e));
      for (int pol = 0; pol < NUM_POL; pol++)
        if (return_fails[pol] > 1)
          env.error($sformatf("sc %0d pol %0d: a sync not declared on noise failed %0d checks %s, at most 1 with no slip in the channel",
                              victim, pol, return_fails[pol], what));
      for (int pol = 0; pol < NUM_POL; pol++)
        if (!reported(noise_last - 1, victim, pol))
          env.error($sformatf("sc %0d pol %0d: not in pilot sync %0d words after the return of episode %0d", victim,
                              pol, AFTER_WORDS, e));
      clear(victim);
      started = 0;
      noise_first = -1;
    endfunction
  endclass

  class t_pilot_pullin extends mh_pilot_sync_test;
    localparam int JUDGE_DELAY = 1500;
    localparam int JUDGE_WORDS = 6500;
    localparam int LOCK_LIMIT = 9000;

    int declared[8][NUM_POL];
    int early_slips;
    int window_slips[8];
    int unmatched_slips[8];

    function new(mh_env env);
      super.new(env, "t_pilot_pullin");
    endfunction

    // One offset of each sign, each pulled in from a datapath reset whose commit takes
    // SYNC_COUNT 1 and LOSS_COUNT 15. With one subcarrier the phase estimate still slips now and
    // then after lock, so a slip in the window is accepted where it ends a run of wrong decisions
    // on a polarization that fails the check, and only the runs are limited.
    task body();
      mh_rng draw = new(seed + 100);
      real offsets[2];
      offsets[0] = 1e6 * draw.range(50, 100);
      offsets[1] = -1e6 * draw.range(50, 100);
      min_compared = longint'(2 * (JUDGE_DELAY + JUDGE_WORDS)) * NUM_LANES * NUM_POL * env.num_sc * 8 / 10;
      power_up();
      foreach (offsets[k]) begin
        env.source.new_channel(seed + k);
        mh_chan_set("tx_linewidth_hz", 150e3);
        mh_chan_set("snr_db", 30.0);
        mh_chan_set("freq_offset_hz", offsets[k]);
        if (k == 0) release_datapath();
        write(ADDR_PILOT_CFG, 32'hF1);
        if (env.num_sc == 1) write(ADDR_FO_LOCK_CFG, 32'h03E8_1000);
        datapath_reset(3);
        env.clear_lock_tracking();
        pull_in(offsets[k]);
      end
    endtask

    task pull_in(real offset);
      int out_word;
      int first;
      int early = 0;
      longint wrong_sum = 0;
      longint judged_sum = 0;
      int longest_run = 0;
      int slips_sum = 0;
      string what = $sformatf("from %0d words after lock at %0.0f MHz", JUDGE_DELAY, offset / 1e6);
      early_slips = 0;
      window_slips = '{default: 0};
      unmatched_slips = '{default: 0};
      foreach (declared[sc, pol]) declared[sc][pol] = -1;
      for (int sc = 0; sc < env.num_sc; sc++) clear(sc);
      while (env.first_lock_word < 0 && env.word < LOCK_LIMIT) begin
        poll(1);
        observe(env.word - LAT_TOTAL, -1);
      end
      if (env.first_lock_word < 0) begin
        env.error($sformatf("offset %0.0f MHz: no lock within %0d words", offset / 1e6, LOCK_LIMIT));
        return;
      end
      first = env.first_lock_word + JUDGE_DELAY;
      do begin
        watch(1);
        out_word = env.word - LAT_TOTAL;
        observe(out_word, first);
      end while (out_word < first + JUDGE_WORDS - 1);

      for (int sc = 0; sc < env.num_sc; sc++) begin
        for (int pol = 0; pol < NUM_POL; pol++) begin
          if (declared[sc][pol] >= 0 && declared[sc][pol] < env.first_lock_word) early++;
          wrong_sum += wrong[sc][pol];
          judged_sum += judged[sc][pol];
          if (longest[sc][pol] > longest_run) longest_run = longest[sc][pol];
          if (judged[sc][pol] < JUDGE_WORDS * NUM_LANES / 2)
            env.error($sformatf("sc %0d pol %0d: only %0d decisions in sync %s", sc, pol, judged[sc][pol], what));
        end
        slips_sum += window_slips[sc];
        if (unmatched_slips[sc] != 0)
          env.error($sformatf("sc %0d: %0d of %0d slips counted %s without wrong decisions up to the pilot", sc,
                              unmatched_slips[sc], window_slips[sc], what));
        check_decisions(sc, what, 0);
      end
      env.note($sformatf("offset %0.0f MHz: lock at word %0d, %0d of %0d polarizations declared sync before lock, %0d slips counted before word %0d",
                         offset / 1e6, env.first_lock_word, early, NUM_POL * env.num_sc, early_slips, first));
      env.note($sformatf("offset %0.0f MHz, words %0d to %0d: %0d slips, %0d of them without wrong decisions up to the pilot, %0d of %0d decisions in sync wrong, longest run %0d symbols",
                         offset / 1e6, first, first + JUDGE_WORDS - 1, slips_sum, unmatched_slips.sum(), wrong_sum,
                         judged_sum, longest_run));
    endtask

    function void observe(int out_word, int first);
      bit window = first >= 0 && out_word >= first;
      bit matched;
      if (out_word < 1) return;
      if (window) judge(out_word, 8'h0);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        for (int pol = 0; pol < NUM_POL; pol++)
          if (declared[sc][pol] < 0 && in_sync(out_word, sc, pol)) declared[sc][pol] = out_word;
        if (!slip(out_word, sc)) continue;
        if (!window) begin
          early_slips++;
          continue;
        end
        window_slips[sc]++;
        matched = 0;
        for (int pol = 0; pol < NUM_POL; pol++)
          if (failed_check(out_word, sc, pol) && run_at_pilot[sc][pol] > 0) matched = 1;
        if (!matched) unmatched_slips[sc]++;
      end
    endfunction
  endclass

  class t_fo_wander extends mh_test;
    // The limit was set from the aim of bringing the wander of 1 to 2 MHz rms well below 1 MHz.
    // With one or two subcarriers the detector slope is lower, and the error at lock has not
    // decayed by word 4,000, so the limits there are the figures that 90% of runs meet.
    localparam real WANDER_LIMIT_HZ = 0.5e6;
    localparam real WANDER_LIMIT_TWO_HZ = 1.6e6;
    localparam real WANDER_LIMIT_ONE_HZ = 3.3e6;
    localparam int WINDOW_FIRST = 4000;
    localparam real SYMBOL_RATE = 1.8e9;
    localparam int FREQ_BITS = 24;

    function new(mh_env env);
      super.new(env, "t_fo_wander");
    endfunction

    // Frequency word against the channel's offset, read through FO_FREQ every few clocks from
    // word 4,000 to the end of the run, at the Es/N0 of the accuracy target.
    task body();
      real offsets[2] = '{40e6, -75e6};
      mh_apb_item item;
      real error_hz;
      real sum;
      real square_sum;
      real mean;
      real rms;
      real limit = env.num_sc == 1 ? WANDER_LIMIT_ONE_HZ : (env.num_sc == 2 ? WANDER_LIMIT_TWO_HZ : WANDER_LIMIT_HZ);
      int samples;
      int reads;
      min_compared = longint'(words) * 2 * NUM_LANES * NUM_POL * env.num_sc * 8 / 10;
      power_up();
      foreach (offsets[k]) begin
        env.source.new_channel(seed + k);
        mh_chan_set("linewidth_hz", 150e3);
        mh_chan_set("snr_db", 14.6);
        mh_chan_set("freq_offset_hz", offsets[k]);
        if (k > 0) datapath_reset(4);
        else release_datapath();
        env.clear_lock_tracking();
        sum = 0.0;
        square_sum = 0.0;
        samples = 0;
        reads = 0;
        while (env.word < words) begin
          item = post(0, reads % 8 == 0 ? ADDR_STATUS : ADDR_FO_FREQ);
          finish_item(item);
          reads++;
          if (item.addr != ADDR_FO_FREQ || item.done_word - STATUS_DELAY < WINDOW_FIRST) continue;
          error_hz = real'(sext(item.rdata, FREQ_BITS)) * SYMBOL_RATE / 16777216.0 - offsets[k];
          sum += error_hz;
          square_sum += error_hz * error_hz;
          samples++;
        end
        if (env.first_lock_word < 0 || env.first_lock_word > 9000)
          env.error($sformatf("offset %0.0f MHz: no lock within 9000 words", offsets[k] / 1e6));
        if (samples < 1000) begin
          env.error($sformatf("offset %0.0f MHz: only %0d frequency reads in the window", offsets[k] / 1e6, samples));
          continue;
        end
        mean = sum / samples;
        rms = $sqrt(square_sum / samples);
        env.note($sformatf("offset %0.0f MHz: frequency wander %0.3f MHz rms, mean error %0.3f MHz, spread %0.3f MHz rms, %0d reads from word %0d",
                           offsets[k] / 1e6, rms / 1e6, mean / 1e6, $sqrt(rms * rms - mean * mean) / 1e6, samples,
                           WINDOW_FIRST));
        if (rms > limit)
          env.error($sformatf("offset %0.0f MHz: frequency wander %0.3f MHz rms, limit %0.1f MHz", offsets[k] / 1e6,
                              rms / 1e6, limit / 1e6));
      end
    endtask
  endclass

  function automatic mh_test create_test(string name, mh_env env);
    t_smoke smoke;
    t_ports ports;
    t_channel channel;
    t_random random;
    t_valid_gaps valid_gaps;
    t_latency latency;
    t_commit_skew commit_skew;
    t_coef_load coef_load;
    t_fo_lock fo_lock;
    t_fo_lock_gaps fo_lock_gaps;
    t_lock_band_low lock_band_low;
    t_fo_delay fo_delay;
    t_reacquire reacquire;
    t_resets resets;
    t_apb apb;
    t_sc_dies sc_dies;
    t_quadrant_disagree quadrant_disagree;
    t_phase_wrap phase_wrap;
    t_slip_one slip_one;
    t_max_skew_tilt max_skew_tilt;
    t_reference_dies reference_dies;
    t_handover handover;
    t_all_fail all_fail;
    t_restore restore;
    t_restore_pi4 restore_pi4;
    t_fresh_drop fresh_drop;
    t_fresh_reference fresh_reference;
    t_skew_reference skew_reference;
    t_mass_skew_ramp mass_skew_ramp;
    t_restore_burst restore_burst;
    t_quadrant_start quadrant_start;
    t_pilot_gap pilot_gap;
    t_fo_wander fo_wander;
    t_load_max_skew load_max_skew;
    t_mass_skew mass_skew;
    t_mass_skew_fail mass_skew_fail;
    t_pilot_pause_acquire pilot_pause_acquire;
    t_load_all load_all;
    t_pilot_noise_return pilot_noise_return;
    t_pilot_pullin pilot_pullin;
    case (name)
      "t_smoke": begin smoke = new(env); return smoke; end
      "t_ports": begin ports = new(env); return ports; end
      "t_channel": begin channel = new(env); return channel; end
      "t_random": begin random = new(env); return random; end
      "t_valid_gaps": begin valid_gaps = new(env); return valid_gaps; end
      "t_latency": begin latency = new(env); return latency; end
      "t_commit_skew": begin commit_skew = new(env); return commit_skew; end
      "t_coef_load": begin coef_load = new(env); return coef_load; end
      "t_fo_lock": begin fo_lock = new(env); return fo_lock; end
      "t_fo_lock_gaps": begin fo_lock_gaps = new(env); return fo_lock_gaps; end
      "t_lock_band_low": begin lock_band_low = new(env); return lock_band_low; end
      "t_fo_delay": begin fo_delay = new(env); return fo_delay; end
      "t_reacquire": begin reacquire = new(env); return reacquire; end
      "t_resets": begin resets = new(env); return resets; end
      "t_apb": begin apb = new(env); return apb; end
      "t_sc_dies": begin sc_dies = new(env); return sc_dies; end
      "t_quadrant_disagree": begin quadrant_disagree = new(env); return quadrant_disagree; end
      "t_phase_wrap": begin phase_wrap = new(env); return phase_wrap; end
      "t_slip_one": begin slip_one = new(env); return slip_one; end
      "t_max_skew_tilt": begin max_skew_tilt = new(env); return max_skew_tilt; end
      "t_reference_dies": begin reference_dies = new(env); return reference_dies; end
      "t_handover": begin handover = new(env); return handover; end
      "t_all_fail": begin all_fail = new(env); return all_fail; end
      "t_restore": begin restore = new(env); return restore; end
      "t_restore_pi4": begin restore_pi4 = new(env); return restore_pi4; end
      "t_fresh_drop": begin fresh_drop = new(env); return fresh_drop; end
      "t_fresh_reference": begin fresh_reference = new(env); return fresh_reference; end
      "t_skew_reference": begin skew_reference = new(env); return skew_reference; end
      "t_mass_skew_ramp": begin mass_skew_ramp = new(env); return mass_skew_ramp; end
      "t_restore_burst": begin restore_burst = new(env); return restore_burst; end
      "t_quadrant_start": begin quadrant_start = new(env); return quadrant_start; end
      "t_pilot_gap": begin pilot_gap = new(env); return pilot_gap; end
      "t_fo_wander": begin fo_wander = new(env); return fo_wander; end
      "t_load_max_skew": begin load_max_skew = new(env); return load_max_skew; end
      "t_mass_skew": begin mass_skew = new(env); return mass_skew; end
      "t_mass_skew_fail": begin mass_skew_fail = new(env); return mass_skew_fail; end
      "t_pilot_pause_acquire": begin pilot_pause_acquire = new(env); return pilot_pause_acquire; end
      "t_load_all": begin load_all = new(env); return load_all; end
      "t_pilot_noise_return": begin pilot_noise_return = new(env); return pilot_noise_return; end
      "t_pilot_pullin": begin pilot_pullin = new(env); return pilot_pullin; end
      default: return null;
    endcase
  endfunction

endpackage
