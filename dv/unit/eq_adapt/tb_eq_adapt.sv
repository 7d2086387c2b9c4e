module tb_eq_adapt
  import mh_pkg::*;
#(
    parameter int NUM_SC = 2
);

  import "DPI-C" function void mh_unit_adapt_reset(input int num_sc);
  import "DPI-C" function void mh_unit_adapt_word(
    input int word, input int sc, input int valid, input int x_re[16], input int x_im[16], input int y_re[2],
    input int y_im[2], input int z_re[8], input int z_im[8], input int nco_phase, input int locked);
  import "DPI-C" function void mh_unit_adapt_block(input int block, input int sc, input int index);
  import "DPI-C" function void mh_unit_adapt_failed(input int clock, input int sc, input int failed);
  import "DPI-C" function void mh_unit_adapt_clock(input int word, input int sc, input int load, input int settings[8],
                                                   input int coef_re[28], input int coef_im[28]);
  import "DPI-C" function int mh_adapt_probe(input string name, input int word, input int sc, input int row,
                                             input int tap);
  import "DPI-C" function int mh_adapt_acquiring(input int clock, input int sc);
  import "DPI-C" function int mh_adapt_restore(input int clock, input int sc);

  localparam int WORDS = 12_000;
  localparam int RING = 64;
  localparam int AHEAD = 40;
  localparam int NUM_COEF = NUM_ROWS * NUM_TAPS;
  localparam int COMMIT_SPACING = 1_500;
  localparam int ERRORS_SHOWN = 10;

  // zero samples, then two loads of taps at +100 and -100 under a weak and a strong leak
  localparam int ZERO_START = WORDS;
  localparam int LEAK_WEAK = WORDS + 60;
  localparam int LEAK_STRONG = WORDS + 1_360;
  localparam int TOTAL_WORDS = WORDS + 2_860;
  localparam int LEAK_TAP = 100;

  // clocks from the end of reset at which each input carries word t - delay
  localparam int IN_DELAY = 0;
  localparam int CFG_DELAY = 1;
  localparam int Y_DELAY = LAT_EQ;
  localparam int Z_DELAY = LAT_EQ + LAT_FO;
  localparam int BPS_DELAY = LAT_EQ + LAT_FO + LAT_BPS;
  localparam int LOCK_DELAY = 18;

  logic clk = 0;
  logic rst_n;

  mh_sample_if #(.NUM_SC(NUM_SC)) in_bus ();
  mh_sym_if #(.NUM_SC(NUM_SC)) y_bus ();
  mh_sym_if #(.NUM_SC(NUM_SC)) z_bus ();
  mh_nco_if nco_bus ();
  mh_bps_if #(.NUM_SC(NUM_SC)) bps_bus ();
  mh_health_if #(.NUM_SC(NUM_SC)) health_bus ();
  mh_cfg_if #(.NUM_SC(NUM_SC)) cfg_bus ();
  mh_coef_if #(.NUM_SC(NUM_SC)) coef_bus ();
  mh_status_if #(.NUM_SC(NUM_SC)) status_bus ();
  mh_adapt_if #(.NUM_SC(NUM_SC)) adapt_bus ();

  mh_eq_adapt #(
      .NUM_SC(NUM_SC)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_if    (in_bus.sink),
      .y_if     (y_bus.sink),
      .z_if     (z_bus.sink),
      .nco_if   (nco_bus.sink),
      .bps_if   (bps_bus.sink),
      .health_if(health_bus.sink),
      .cfg_if   (cfg_bus.sink),
      .coef_if  (coef_bus.source),
      .status_if(status_bus.adapt),
      .adapt_if (adapt_bus.source)
  );

  always #1 clk = ~clk;

  // alignments cancelled by a configured frozen or CMA mode, and clocks of acquiring after a re-seed
  int cancelled[NUM_SC];
  int reseed_acquiring[NUM_SC];

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_cover
    always @(posedge clk) begin
      if (rst_n) begin
        if (dut.g_sc[sc].u_sc.u_control.align_state != 0 && !dut.g_sc[sc].u_sc.u_control.align_mode)
          cancelled[sc]++;
        if (adapt_bus.acquiring[sc] && status_bus.mode[sc] != MODE_CMA) reseed_acquiring[sc]++;
      end
    end
  end

  // stimulus of every word, drawn ahead of its use
  int valid[RING][NUM_SC];
  int x_re[RING][NUM_SC][16];
  int x_im[RING][NUM_SC][16];
  int y_re[RING][NUM_SC][8];
  int y_im[RING][NUM_SC][8];
  int z_re[RING][NUM_SC][8];
  int z_im[RING][NUM_SC][8];
  int index[RING][NUM_SC];
  int phase[RING][NUM_LANES];
  int locked[RING];
  int marker[RING];
  int load[RING];
  int settings[RING][NUM_SC][8];
  int coef_re[RING][NUM_SC][NUM_COEF];
  int coef_im[RING][NUM_SC][NUM_COEF];
  int failed[NUM_SC];

  int current_settings[NUM_SC][8];
  int current_re[NUM_SC][NUM_COEF];
  int current_im[NUM_SC][NUM_COEF];
  int errors;
  int compared;
  int loads;
  int leak_checked;

  function automatic int uniform(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int slot(int word);
    return ((word % RING) + RING) % RING;
  endfunction

  function void error(string message);
    errors++;
    if (errors <= ERRORS_SHOWN) $display("ERROR %s", message);
  endfunction

  // a new configuration, and sometimes new taps, degenerate ones included
  function void draw_configuration(int word);
    current_settings[0][1] = uniform(6, 10);
    current_settings[0][2] = uniform(7, 11);
    current_settings[0][3] = uniform(0, 3) == 0 ? 0 : uniform(8, 15);
    current_settings[0][4] = uniform(700, 1000);
    current_settings[0][5] = uniform(0, 1) == 1 ? 'hFFFF : uniform(0, 800);
    current_settings[0][6] = uniform(0, 4);
    current_settings[0][7] = uniform(0, 2) == 0 ? 'hFFF : uniform(0, 512);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int k = 1; k < 8; k++) current_settings[sc][k] = current_settings[0][k];
      current_settings[sc][0] = word == 0 ? (sc == 0 ? 3 : 2) : uniform(0, 3);
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int c = 0; c < NUM_COEF; c++) begin
        current_re[sc][c] = uniform(-60, 60);
        current_im[sc][c] = uniform(-60, 60);
      end
      current_re[sc][ROW_XX*NUM_TAPS+CENTER_TAP] = uniform(700, 1100);
      current_re[sc][ROW_YY*NUM_TAPS+CENTER_TAP] = uniform(700, 1100);
      if (uniform(0, 3) == 0)
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          current_re[sc][ROW_YX*NUM_TAPS+tap] = current_re[sc][ROW_XX*NUM_TAPS+tap];
          current_im[sc][ROW_YX*NUM_TAPS+tap] = current_im[sc][ROW_XX*NUM_TAPS+tap];
          current_re[sc][ROW_YY*NUM_TAPS+tap] = current_re[sc][ROW_XY*NUM_TAPS+tap];
          current_im[sc][ROW_YY*NUM_TAPS+tap] = current_im[sc][ROW_XY*NUM_TAPS+tap];
        end
    end
  endfunction

  // CMA as configured, so neither alignment nor re-seed touches the rows, and every tap a mirrored pair
  function void draw_leak_configuration(int word);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      current_settings[sc] = '{1, 6, 9, word == LEAK_WEAK ? 15 : 6, 850, 'hFFFF, 1, 0};
      for (int c = 0; c < NUM_COEF; c++) begin
        current_re[sc][c] = c % 2 == 0 ? LEAK_TAP : -LEAK_TAP;
        current_im[sc][c] = -current_re[sc][c];
      end
    end
  endfunction

  function automatic void draw_word(int word);
    int s = slot(word);
    int model_y_re[2];
    int model_y_im[2];
    int model_z_re[8];
    int model_z_im[8];
    bit leak_commit = word == LEAK_WEAK || word == LEAK_STRONG;
    bit commit = word == 0 || (word < ZERO_START && word % COMMIT_SPACING == 700) || leak_commit;
    if (leak_commit) draw_leak_configuration(word);
    else if (commit) draw_configuration(word);
    marker[s] = commit;
    load[s] = word == 0 || leak_commit ? (1 << NUM_SC) - 1 : (commit ? uniform(0, (1 << NUM_SC) - 1) : 0);
    locked[s] = word >= 300 && !(word >= 4000 && word < 4100);
    for (int lane = 0; lane < NUM_LANES; lane++) phase[s][lane] = uniform(0, 4095);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      settings[s][sc] = current_settings[sc];
      coef_re[s][sc] = current_re[sc];
      coef_im[s][sc] = current_im[sc];
      valid[s][sc] = (word >= 6000 && word < 6400) ? uniform(0, 3) != 0 : uniform(0, 199) != 0;
      if (word >= ZERO_START) valid[s][sc] = 1;
      for (int k = 0; k < 16; k++) begin
        x_re[s][sc][k] = valid[s][sc] && word < ZERO_START ? uniform(-400, 400) : 0;
        x_im[s][sc][k] = valid[s][sc] && word < ZERO_START ? uniform(-400, 400) : 0;
      end
      for (int k = 0; k < 8; k++) begin
        y_re[s][sc][k] = uniform(-260, 260);
        y_im[s][sc][k] = uniform(-260, 260);
        z_re[s][sc][k] = uniform(-260, 260);
        z_im[s][sc][k] = uniform(-260, 260);
      end
      index[s][sc] = uniform(0, 15);
      model_y_re = '{y_re[s][sc][0], y_re[s][sc][4]};
      model_y_im = '{y_im[s][sc][0], y_im[s][sc][4]};
      model_z_re = z_re[s][sc];
      model_z_im = z_im[s][sc];
      mh_unit_adapt_word(word, sc, valid[s][sc], x_re[s][sc], x_im[s][sc], model_y_re, model_y_im, model_z_re,
                         model_z_im, phase[s][0], locked[s]);
      mh_unit_adapt_block(word, sc, index[s][sc]);
    end
  endfunction

  // inputs of clock t, each carrying its own word
  task automatic drive(int t);
    int n;
    n = t - IN_DELAY;
    in_bus.valid = '0;
    in_bus.pilot = '0;
    in_bus.samples = '0;
    in_bus.marker = n >= 0 && marker[slot(n)];
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (n < 0) continue;
      in_bus.valid[sc] = valid[slot(n)][sc][0];
      for (int pol = 0; pol < NUM_POL; pol++)
        for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
          in_bus.samples[sc][pol][k].re = SAMPLE_W'(x_re[slot(n)][sc][pol*8+k]);
          in_bus.samples[sc][pol][k].im = SAMPLE_W'(x_im[slot(n)][sc][pol*8+k]);
        end
    end

    n = t - CFG_DELAY;
    cfg_bus.load = n >= 0 && marker[slot(n)] ? NUM_SC'(load[slot(n)]) : '0;
    cfg_bus.fo = '0;
    cfg_bus.cpr = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      cfg_bus.sc[sc] = '0;
      cfg_bus.sc[sc].enable = 1'b1;
      cfg_bus.sc[sc].soft_scale = 8'h20;
      if (n >= 0) begin
        cfg_bus.sc[sc].adapt_mode = MODE_W'(settings[slot(n)][sc][0]);
        for (int c = 0; c < NUM_COEF; c++) begin
          cfg_bus.coef[sc][c/NUM_TAPS][c%NUM_TAPS].re = COEF_W'(coef_re[slot(n)][sc][c]);
          cfg_bus.coef[sc][c/NUM_TAPS][c%NUM_TAPS].im = COEF_W'(coef_im[slot(n)][sc][c]);
        end
      end else begin
        cfg_bus.coef[sc] = '0;
        cfg_bus.coef[sc][ROW_XX][CENTER_TAP].re = COEF_W'(COEF_ONE);
        cfg_bus.coef[sc][ROW_YY][CENTER_TAP].re = COEF_W'(COEF_ONE);
      end
    end

    // the adaptation settings are global in the configuration, taken from subcarrier 0
    cfg_bus.adapt = '0;
    if (n >= 0) begin
      cfg_bus.adapt.mu_cma = 4'(settings[slot(n)][0][1]);
      cfg_bus.adapt.mu_dd = 4'(settings[slot(n)][0][2]);
      cfg_bus.adapt.leak_shift = 4'(settings[slot(n)][0][3]);
      cfg_bus.adapt.cma_radius = 16'(settings[slot(n)][0][4]);
      cfg_bus.adapt.cma_threshold = 16'(settings[slot(n)][0][5]);
      cfg_bus.adapt.cma_intervals = 8'(settings[slot(n)][0][6]);
      cfg_bus.adapt.degen_threshold = 12'(settings[slot(n)][0][7]);
    end

    n = t - Y_DELAY;
    y_bus.lane_valid = '0;
    y_bus.pilot = '0;
    y_bus.tag = '0;
    y_bus.data = '0;
    y_bus.marker = n >= 0 && marker[slot(n)];
    for (int sc = 0; sc < NUM_SC; sc++)
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        y_bus.tag[sc][lane] = TAG_W'(n);
        if (n < 0) continue;
        y_bus.lane_valid[sc][lane] = valid[slot(n)][sc][0];
        for (int pol = 0; pol < NUM_POL; pol++) begin
          y_bus.data[sc][pol][lane].re = SYM_W'(y_re[slot(n)][sc][pol*4+lane]);
          y_bus.data[sc][pol][lane].im = SYM_W'(y_im[slot(n)][sc][pol*4+lane]);
        end
      end

    n = t - Z_DELAY;
    z_bus.lane_valid = '0;
    z_bus.pilot = '0;
    z_bus.tag = '0;
    z_bus.data = '0;
    z_bus.marker = n >= 0 && marker[slot(n)];
    nco_bus.phase = '0;
    nco_bus.freq = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) if (n >= 0) nco_bus.phase[lane] = PHASE_W'(phase[slot(n)][lane]);
    for (int sc = 0; sc < NUM_SC; sc++)
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        z_bus.tag[sc][lane] = TAG_W'(n);
        if (n < 0) continue;
        z_bus.lane_valid[sc][lane] = valid[slot(n)][sc][0];
        for (int pol = 0; pol < NUM_POL; pol++) begin
          z_bus.data[sc][pol][lane].re = SYM_W'(z_re[slot(n)][sc][pol*4+lane]);
          z_bus.data[sc][pol][lane].im = SYM_W'(z_im[slot(n)][sc][pol*4+lane]);
        end
      end

    n = t - BPS_DELAY;
    bps_bus.valid = '0;
    bps_bus.index = '0;
    bps_bus.quality = '0;
    bps_bus.tag = '0;
    bps_bus.marker = n >= 0 && marker[slot(n)];
    for (int sc = 0; sc < NUM_SC; sc++) begin
      bps_bus.tag[sc] = TAG_W'(n);
      if (n < 0) continue;
      bps_bus.valid[sc] = valid[slot(n)][sc][0];
      bps_bus.index[sc] = INDEX_W'(index[slot(n)][sc]);
    end

    n = t - LOCK_DELAY;
    nco_bus.locked = n >= 0 && locked[slot(n)][0];

    // failures on subcarrier 0 for a while, presented from clock t on
    for (int sc = 0; sc < NUM_SC; sc++) begin
      int now;
      now = sc == 0 && t >= 5000 && t < 5300;
      if (now != failed[sc]) mh_unit_adapt_failed(t, sc, now);
      failed[sc] = now;
      health_bus.failed[sc] = 1'(now);
    end
    health_bus.offset = '0;
  endtask

  // outputs seen in clock t against the model, which has run through clock t
  function void compare(int t);
    int model_re;
    int model_im;
    int model_flag;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int c = 0; c < NUM_COEF; c++) begin
        model_re = mh_adapt_probe("adapt_coef_re", t - 2, sc, c / NUM_TAPS, c % NUM_TAPS);
        model_im = mh_adapt_probe("adapt_coef_im", t - 2, sc, c / NUM_TAPS, c % NUM_TAPS);
        compared++;
        if (int'(coef_bus.coef[sc][c/NUM_TAPS][c%NUM_TAPS].re) != model_re ||
            int'(coef_bus.coef[sc][c/NUM_TAPS][c%NUM_TAPS].im) != model_im)
          error($sformatf("clock %0d sc %0d row %0d tap %0d: model %0d %0d, seen %0d %0d", t, sc, c / NUM_TAPS,
                          c % NUM_TAPS, model_re, model_im, int'(coef_bus.coef[sc][c/NUM_TAPS][c%NUM_TAPS].re),
                          int'(coef_bus.coef[sc][c/NUM_TAPS][c%NUM_TAPS].im)));
      end
      model_flag = mh_adapt_acquiring(t, sc);
      if (model_flag >= 0 && int'(adapt_bus.acquiring[sc]) != model_flag)
        error($sformatf("clock %0d sc %0d: acquiring %0b, model %0d", t, sc, adapt_bus.acquiring[sc], model_flag));
      model_flag = mh_adapt_probe("adapt_mode", t - 1, sc, 0, 0);
      if (int'(status_bus.mode[sc]) != model_flag || status_bus.acquiring[sc] != (model_flag == int'(MODE_CMA)) ||
          status_bus.tracking[sc] != (model_flag == int'(MODE_DD)))
        error($sformatf("clock %0d sc %0d: status mode %0d acquiring %0b tracking %0b, model mode %0d", t, sc,
                        status_bus.mode[sc], status_bus.acquiring[sc], status_bus.tracking[sc], model_flag));
      model_flag = mh_adapt_restore(t, sc);
      if (model_flag >= 0 && int'(adapt_bus.restore[sc]) != model_flag)
        error($sformatf("clock %0d sc %0d: restore %0b, model %0d", t, sc, adapt_bus.restore[sc], model_flag));
      if (adapt_bus.restore[sc]) loads++;
    end
  endfunction

  // With zero samples only the leak moves the taps, so a tap loaded at +h and its mirror at -h must stay mirrored.
  // The coefficient is the floor of the state, so a mirrored pair of coefficients sums to 0 or -1.
  function void check_leak(int t);
    int re;
    int im;
    int magnitude;
    if (t < LEAK_WEAK + 3 || t == LEAK_STRONG + 1 || t == LEAK_STRONG + 2) return;
    for (int sc = 0; sc < NUM_SC; sc++)
      for (int c = 0; c < NUM_COEF; c++) begin
        re = int'(coef_bus.coef[sc][c/NUM_TAPS][c%NUM_TAPS].re);
        im = int'(coef_bus.coef[sc][c/NUM_TAPS][c%NUM_TAPS].im);
        leak_checked++;
        if (re + im != 0 && re + im != -1)
          error($sformatf("clock %0d sc %0d row %0d tap %0d: taps loaded at %0d and %0d leaked to %0d and %0d", t,
                          sc, c / NUM_TAPS, c % NUM_TAPS, c % 2 == 0 ? LEAK_TAP : -LEAK_TAP,
                          c % 2 == 0 ? -LEAK_TAP : LEAK_TAP, re, im));
        // h >>> 10 over about 1,500 updates leaves 100 (1 - 2^-10)^1500, about 23
        if (t == TOTAL_WORDS - 1) begin
          magnitude = re < 0 ? -re : re;
          if (magnitude < 15 || magnitude > 35)
            error($sformatf("sc %0d row %0d tap %0d: %0d after %0d clocks of leak h >>> 10, expected about 23", sc,
                            c / NUM_TAPS, c % NUM_TAPS, re, t - LEAK_STRONG - 1));
        end
      end
  endfunction

  initial begin
    errors = 0;
    leak_checked = 0;
    compared = 0;
    loads = 0;
    failed = '{default: 0};
    mh_unit_adapt_reset(NUM_SC);
    rst_n = 0;
    for (int word = 0; word < AHEAD; word++) draw_word(word);
    drive(-100);
    repeat (4) @(negedge clk);
    rst_n = 1;
    drive(0);
    for (int t = 1; t < TOTAL_WORDS; t++) begin
      @(negedge clk);
      draw_word(t + AHEAD - 1);
      for (int sc = 0; sc < NUM_SC; sc++)
        mh_unit_adapt_clock(t - 1, sc, ((load[slot(t - 1)] >> sc) & 1) & marker[slot(t - 1)], settings[slot(t - 1)][sc],
                            coef_re[slot(t - 1)][sc], coef_im[slot(t - 1)][sc]);
      drive(t);

      // acquiring is decoded from cfg_if without a register, so the outputs are sampled after this clock's inputs
      #0.1;
      if (t >= 2) compare(t);
      if (t >= LEAK_WEAK) check_leak(t);
    end
    $display("unit_eq_adapt: %0d taps compared over %0d clocks, %0d restore pulses, %0d mirrored leak pairs",
             compared, TOTAL_WORDS, loads, leak_checked);
    $display("unit_eq_adapt: %0d alignments cancelled by the configured mode, %0d clocks of acquiring after a re-seed",
             cancelled.sum(), reseed_acquiring.sum());
    if (cancelled.sum() == 0) error("no alignment was cancelled by a configured frozen or CMA mode");
    if (reseed_acquiring.sum() == 0) error("acquiring never raised by a re-seed");
    if (errors == 0) $display("unit_eq_adapt PASSED");
    else $display("unit_eq_adapt FAILED with %0d errors", errors);
    $finish;
  end

endmodule
