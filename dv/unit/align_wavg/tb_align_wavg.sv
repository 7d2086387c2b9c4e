module tb_align_wavg
  import mh_pkg::*;
#(
    parameter int NUM_SC = 3
);

  import "DPI-C" function void mh_model_init(input int num_sc);
  import "DPI-C" function void mh_model_shadow_write(input int addr, input int data, input int strb);
  import "DPI-C" function void mh_unit_wavg_init(input int num_sc);
  import "DPI-C" function void mh_unit_wavg_commit(input int word);
  import "DPI-C" function void mh_unit_wavg_step(
    input int valid[8], input int index[8], input int quality[8], input int pilot[8], input int locked,
    input int acquiring[8], input int restore[8], output int lane_valid[8], output int phase[32],
    output int lane_pilot[8], output int restart[8], output int weight[8], output int failed[8],
    output int offset[8], output int snr[8], output int reference_sc, output int phase_valid);

  localparam int WORDS = 20_480;
  localparam int RING = 128;
  localparam int DATA_CLOCK = LAT_EQ + LAT_FO;
  localparam int BLOCK_CLOCK = DATA_CLOCK + LAT_BPS;
  localparam int MODEL_CLOCK = BLOCK_CLOCK + 2;
  localparam int PHASE_CLOCK = BLOCK_CLOCK + LAT_ALIGN_PHASE + LAT_WAVG;
  localparam int PILOT_SPACING = 64;
  localparam int WEIGHT_ONE = 1 << WEIGHT_FRAC;
  localparam int SKEW[3] = '{5, 0, 13};

  // events, in words
  localparam int SILENT_FIRST = 3000;
  localparam int SILENT_LAST = 4500;
  localparam int NOISY_FIRST = 6000;
  localparam int NOISY_LAST = 7500;
  localparam int UNLOCK_FIRST = 9000;
  localparam int UNLOCK_LAST = 9400;
  localparam int RESTORE_WORD = 10_000;
  localparam int HANDOVER_WORD = 11_008;
  localparam int DISABLE_WORD = 12_800;
  localparam int ENABLE_WORD = 14_080;
  localparam int RAMP_FIRST = 16_384;
  localparam int REF_GAP_FIRST = 17_500;
  localparam int REF_GAP_LAST = 18_100;
  localparam int LOAD_ALL_WORD = 19_200;
  localparam int WATCH_WORDS = 400;

  // A residual of 4 MHz turns the phase by 4e6 / 1.8e9 turn per symbol, 36.4 LSB per word.
  localparam real RAMP_STEP = 4.0e6 / 1.8e9 * 4096.0 * 4.0;
  localparam int PHASE_LIMIT = 64;
  localparam int MEAN_WORDS = 16;

  // register fields of the configuration copies
  localparam int ADDR_SC_ENABLE = 'h00C;
  localparam int ADDR_REF_CFG = 'h010;
  localparam int ADDR_FAIL_CFG = 'h028;
  localparam int ADDR_SC_CFG = 'h100;

  logic clk = 0;
  logic rst_n;
  logic fo_locked;

  mh_sym_if #(.NUM_SC(NUM_SC)) data_in_bus ();
  mh_sym_if #(.NUM_SC(NUM_SC)) data_out_bus ();
  mh_bps_if #(.NUM_SC(NUM_SC)) bps_bus ();
  mh_phase_if #(.NUM_SC(NUM_SC)) align_bus ();
  mh_phase_if #(.NUM_SC(NUM_SC)) wavg_bus ();
  mh_health_if #(.NUM_SC(NUM_SC)) health_bus ();
  mh_adapt_if #(.NUM_SC(NUM_SC)) adapt_bus ();
  mh_cfg_if #(.NUM_SC(NUM_SC)) cfg_bus ();
  mh_status_if #(.NUM_SC(NUM_SC)) status_bus ();

  mh_align #(
      .NUM_SC(NUM_SC)
  ) u_align (
      .clk        (clk),
      .rst_n      (rst_n),
      .data_in_if (data_in_bus.sink),
      .bps_if     (bps_bus.sink),
      .cfg_if     (cfg_bus.sink),
      .health_if  (health_bus.sink),
      .phase_if   (align_bus.source),
      .data_out_if(data_out_bus.source)
  );

  mh_wavg #(
      .NUM_SC(NUM_SC)
  ) u_wavg (
      .clk      (clk),
      .rst_n    (rst_n),
      .fo_locked(fo_locked),
      .in_if    (align_bus.sink),
      .cfg_if   (cfg_bus.sink),
      .adapt_if (adapt_bus.sink),
      .out_if   (wavg_bus.source),
      .health_if(health_bus.source),
      .status_if(status_bus.wavg)
  );

  always #1 clk = ~clk;

  int clock;
  int errors;
  int errors_shown = 20;
  int seed = 1;
  bit stop_on_error;
  longint compared;
  longint weight_checks;
  int boundaries_failed[NUM_SC];
  int handed_over;

  // per-word stimulus, kept until the outputs that depend on it are checked
  int word_valid[RING][8];
  int word_pilot[RING][8];
  int word_data[RING][NUM_SC][NUM_POL][NUM_LANES];
  int block_index[RING][8];
  int block_quality[RING][8];
  int index_state[NUM_SC];
  real ramp_base[NUM_SC];
  real true_phase[RING][NUM_SC];

  // common phase against the ramp while the reference's lanes are invalid
  real deviation[RING];
  bit deviation_valid[RING];
  real ramp_baseline;
  bit ramp_baseline_valid;
  real ramp_largest;
  int ramp_checks;
  real load_largest;
  int load_checks;

  // model results of the call in clock c, checked in clock c + 1
  int model_valid[8];
  int model_phase[32];
  int model_pilot[8];
  int model_restart[8];
  int model_weight[8];
  int model_failed[8];
  int model_offset[8];
  int model_snr[8];
  int model_reference;
  int model_phase_valid;
  bit model_ready;

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function void error(string message);
    errors++;
    if (errors <= errors_shown) $display("ERROR clock %0d: %s", clock, message);
    if (stop_on_error) finish();
  endfunction

  function void finish();
    $display("tb_align_wavg: %0d lanes compared, %0d weight checks, failures seen %0d %0d, handover %0d",
             compared, weight_checks, boundaries_failed[1], NUM_SC > 2 ? boundaries_failed[2] : 0, handed_over);
    if (errors == 0) $display("unit_align_wavg PASSED");
    else $display("unit_align_wavg FAILED with %0d errors", errors);
    $finish;
  endfunction

  function void shadow(int addr, int data);
    mh_model_shadow_write(addr, data, 'hF);
  endfunction

  // configuration seen by both units, switched in the commit clock of word M
  task automatic configure(bit [2:0] reference, bit [7:0] enable);
    shadow(ADDR_SC_ENABLE, int'(enable));
    shadow(ADDR_REF_CFG, int'(reference));
    cfg_bus.cpr.pref_ref = reference;
    for (int sc = 0; sc < NUM_SC; sc++) cfg_bus.sc[sc].enable = enable[sc];
  endtask

  // Block of word n: index walk per subcarrier, noise-like quality while noisy. From RAMP_FIRST
  // every subcarrier's index follows one phase ramp from its own start, dithered by up to a
  // quarter of a test-phase step, and the reference loses its lanes for a while.
  task automatic make_word(int word);
    int slot = word % RING;
    for (int sc = 0; sc < NUM_SC_MAX; sc++) begin
      word_valid[slot][sc] = 0;
      word_pilot[slot][sc] = 0;
      block_index[slot][sc] = 8;
      block_quality[slot][sc] = 0;
    end
    for (int sc = 0; sc < NUM_SC; sc++) begin
      word_valid[slot][sc] = int'(!(sc == 1 && word >= SILENT_FIRST && word <= SILENT_LAST) && $urandom % 64 != 0);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if ((4 * word + lane) % PILOT_SPACING == (11 + 23 * sc) % PILOT_SPACING) word_pilot[slot][sc] = 1 << lane;
        for (int pol = 0; pol < NUM_POL; pol++) word_data[slot][sc][pol][lane] = random_range(0, (1 << (2 * SYM_W)) - 1);
      end
      if ($urandom % 8 == 0) index_state[sc] = (index_state[sc] + random_range(-1, 1) + 16) % 16;
      block_index[slot][sc] = index_state[sc];
      block_quality[slot][sc] = random_range(1500, 2500) + 600 * sc;
      if (sc == NUM_SC - 1 && word >= NOISY_FIRST && word <= NOISY_LAST) begin
        block_index[slot][sc] = random_range(0, 15);
        block_quality[slot][sc] = random_range(9000, 11000);
      end
      if (word >= RAMP_FIRST) begin
        if (word == RAMP_FIRST) ramp_base[sc] = real'((block_index[slot][sc] - 8) * 64);
        true_phase[slot][sc] = ramp_base[sc] + RAMP_STEP * real'(word - RAMP_FIRST);
        block_index[slot][sc] = (int'($floor((true_phase[slot][sc] + real'(random_range(-16, 16))) / 64.0 + 0.5)) % 16 + 24) % 16;
        if (sc == 1 && word >= REF_GAP_FIRST && word <= REF_GAP_LAST) word_valid[slot][sc] = 0;
      end
      if (word_valid[slot][sc] == 0) block_quality[slot][sc] = 0;
    end
  endtask

  task automatic drive(int c);
    int data_word = c - DATA_CLOCK;
    int block_word = c - BLOCK_CLOCK;
    int slot;
    data_in_bus.marker = data_word == 0;
    bps_bus.marker = block_word == 0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      slot = data_word % RING;
      data_in_bus.lane_valid[sc] = data_word >= 0 && word_valid[slot][sc] != 0 ? 4'hF : 4'h0;
      data_in_bus.pilot[sc] = data_word >= 0 && word_valid[slot][sc] != 0 ? 4'(word_pilot[slot][sc]) : 4'h0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        data_in_bus.tag[sc][lane] = TAG_W'(data_word);
        for (int pol = 0; pol < NUM_POL; pol++)
          data_in_bus.data[sc][pol][lane] = data_word >= 0 ? sym_t'(24'(word_data[slot][sc][pol][lane])) : '0;
      end
      slot = block_word % RING;
      bps_bus.valid[sc] = block_word >= 0 && word_valid[slot][sc] != 0;
      bps_bus.index[sc] = block_word >= 0 ? INDEX_W'(block_index[slot][sc]) : '0;
      bps_bus.quality[sc] = block_word >= 0 ? QUAL_W'(block_quality[slot][sc]) : '0;
      bps_bus.tag[sc] = TAG_W'(block_word);
    end
    fo_locked = !(c - MODEL_CLOCK >= UNLOCK_FIRST && c - MODEL_CLOCK <= UNLOCK_LAST);
    adapt_bus.acquiring = '0;
    adapt_bus.restore = '0;
    if (c - MODEL_CLOCK == RESTORE_WORD && NUM_SC > 2) adapt_bus.restore[2] = 1'b1;
    if (c - MODEL_CLOCK == LOAD_ALL_WORD) adapt_bus.restore = '1;
  endtask

  task automatic step_model(int c);
    int n = c - MODEL_CLOCK;
    int slot = n % RING;
    int acquiring[8];
    int restore[8];
    int valid[8];
    int pilot[8];
    if (n < 0) return;
    acquiring = '{default: 0};
    restore = '{default: 0};
    for (int sc = 0; sc < NUM_SC; sc++) begin
      restore[sc] = int'(adapt_bus.restore[sc]);
      valid[sc] = word_valid[slot][sc];
      pilot[sc] = word_valid[slot][sc] != 0 ? word_pilot[slot][sc] : 0;
    end
    for (int sc = NUM_SC; sc < NUM_SC_MAX; sc++) begin
      valid[sc] = 0;
      pilot[sc] = 0;
    end
    mh_unit_wavg_step(valid, block_index[slot], block_quality[slot], pilot, int'(fo_locked), acquiring, restore,
                      model_valid, model_phase, model_pilot, model_restart, model_weight, model_failed,
                      model_offset, model_snr, model_reference, model_phase_valid);
    model_ready = n >= 7;
  endtask

  task automatic check(int c);
    int out_word = c - PHASE_CLOCK;
    int position;
    int symbol;
    int slot;
    int weight_sum = 0;
    if (!model_ready) return;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (int'(wavg_bus.lane_valid[sc]) != model_valid[sc])
        error($sformatf("word %0d sc %0d: lane valid 0x%0h, model 0x%0h", out_word, sc, wavg_bus.lane_valid[sc],
                        model_valid[sc]));
      if (int'(wavg_bus.restart[sc]) != model_restart[sc])
        error($sformatf("word %0d sc %0d: restart %0b, model %0d", out_word, sc, wavg_bus.restart[sc], model_restart[sc]));
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!wavg_bus.lane_valid[sc][lane]) continue;
        compared++;
        if (int'(wavg_bus.phase[sc][lane]) != model_phase[sc*4+lane])
          error($sformatf("word %0d sc %0d lane %0d: phase %0d, model %0d", out_word, sc, lane,
                          wavg_bus.phase[sc][lane], model_phase[sc*4+lane]));
        if (wavg_bus.pilot[sc][lane] != model_pilot[sc][lane])
          error($sformatf("word %0d sc %0d lane %0d: pilot %0b, model %0b", out_word, sc, lane,
                          wavg_bus.pilot[sc][lane], model_pilot[sc][lane]));

        // the data of the same position, delayed by the skew
        position = 4 * out_word + lane;
        symbol = position - SKEW[sc];
        if (symbol < 0) error($sformatf("word %0d sc %0d lane %0d: valid before the first symbol", out_word, sc, lane));
        else begin
          slot = (symbol / 4) % RING;
          for (int pol = 0; pol < NUM_POL; pol++)
            if (int'(data_out_bus.data[sc][pol][lane]) != word_data[slot][sc][pol][symbol%4])
              error($sformatf("word %0d sc %0d pol %0d lane %0d: data of symbol %0d delayed wrongly", out_word, sc, pol,
                              lane, symbol));
        end
      end
      if (data_out_bus.lane_valid[sc] != wavg_bus.lane_valid[sc])
        error($sformatf("word %0d sc %0d: data valid 0x%0h, phase valid 0x%0h", out_word, sc, data_out_bus.lane_valid[sc],
                        wavg_bus.lane_valid[sc]));

      // status of mh_wavg
      if (int'(status_bus.weight[sc]) != model_weight[sc])
        error($sformatf("sc %0d: weight %0d, model %0d", sc, status_bus.weight[sc], model_weight[sc]));
      if (int'(health_bus.failed[sc]) != model_failed[sc])
        error($sformatf("sc %0d: failed %0b, model %0d", sc, health_bus.failed[sc], model_failed[sc]));
      if (int'(health_bus.offset[sc]) != model_offset[sc])
        error($sformatf("sc %0d: offset %0d, model %0d", sc, health_bus.offset[sc], model_offset[sc]));
      if (int'(status_bus.snr[sc]) != model_snr[sc])
        error($sformatf("sc %0d: snr %0d, model %0d", sc, status_bus.snr[sc], model_snr[sc]));
      if (health_bus.failed[sc]) boundaries_failed[sc]++;
      weight_sum += int'(status_bus.weight[sc]);
    end
    if (int'(status_bus.reference_sc) != model_reference)
      error($sformatf("reference %0d, model %0d", status_bus.reference_sc, model_reference));
    if (int'(status_bus.phase_valid) != model_phase_valid)
      error($sformatf("phase valid %0b, model %0d", status_bus.phase_valid, model_phase_valid));
    if (status_bus.reference_sc == 1) handed_over++;
    if (out_word >= RAMP_FIRST) check_ramp(out_word);

    // floor(W / 16) of each weight loses less than one LSB
    weight_checks++;
    if (weight_sum != 0 && (weight_sum > WEIGHT_ONE || weight_sum < WEIGHT_ONE - NUM_SC + 1))
      error($sformatf("weights sum to %0d", weight_sum));
  endtask

  function automatic real wrap_quarter(real value);
    return value - 1024.0 * $floor((value + 512.0) / 1024.0);
  endfunction

  // Phase to mh_slice of the subcarriers other than sc 1 against their ramp, mean of the lanes of
  // a word and then of MEAN_WORDS words, held within PHASE_LIMIT of its value before the gap of the
  // reference and before the restore of every subcarrier. A hold would fall behind the ramp.
  function automatic void check_ramp(int out_word);
    int symbol;
    int count = 0;
    real sum = 0.0;
    real mean = 0.0;
    real step;
    deviation_valid[out_word%RING] = 0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (sc == 1) continue;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!wavg_bus.lane_valid[sc][lane]) continue;
        symbol = 4 * out_word + lane - SKEW[sc];
        if (symbol / 4 < RAMP_FIRST) return;
        sum += wrap_quarter(real'(wavg_bus.phase[sc][lane]) - true_phase[(symbol/4)%RING][sc]);
        count++;
      end
    end
    if (count == 0) return;
    deviation[out_word%RING] = sum / count;
    deviation_valid[out_word%RING] = 1;
    for (int n = out_word - MEAN_WORDS + 1; n <= out_word; n++) begin
      if (!deviation_valid[n%RING]) return;
      mean += deviation[n%RING] / MEAN_WORDS;
    end
    if (out_word == REF_GAP_FIRST - 1 || out_word == LOAD_ALL_WORD - 1) begin
      ramp_baseline = mean;
      ramp_baseline_valid = 1;
    end else if (ramp_baseline_valid && out_word >= REF_GAP_FIRST && out_word <= REF_GAP_LAST + WATCH_WORDS) begin
      step = wrap_quarter(mean - ramp_baseline);
      if (step < 0.0) step = -step;
      ramp_checks++;
      if (step > ramp_largest) ramp_largest = step;
      if (step > PHASE_LIMIT && step == ramp_largest)
        error($sformatf("word %0d: phase %0.1f LSB off its value before the reference's gap", out_word, step));
    end else if (ramp_baseline_valid && out_word >= LOAD_ALL_WORD && out_word <= LOAD_ALL_WORD + WATCH_WORDS) begin
      step = wrap_quarter(mean - ramp_baseline);
      if (step < 0.0) step = -step;
      load_checks++;
      if (step > load_largest) load_largest = step;
      if (step > PHASE_LIMIT && step == load_largest)
        error($sformatf("word %0d: phase %0.1f LSB off its value before the restore of every subcarrier", out_word,
                        step));
    end
  endfunction

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("ERRORS=%d", errors_shown));
    stop_on_error = $test$plusargs("STOP_ON_ERROR");
    void'($urandom(seed));
    mh_model_init(NUM_SC);

    // configuration before the end of reset
    cfg_bus.fo = '0;
    cfg_bus.adapt = '0;
    cfg_bus.coef = '0;
    cfg_bus.load = '0;
    cfg_bus.cpr = '0;
    cfg_bus.cpr.outlier_phase = 8'h40;
    cfg_bus.cpr.outlier_quality = QUAL_W'('h1FFFF);
    cfg_bus.cpr.min_valid = 5'd8;
    cfg_bus.cpr.track_shift = 4'd2;
    cfg_bus.cpr.var_threshold = 16'h1800;
    cfg_bus.cpr.fail_count = 4'd3;
    cfg_bus.cpr.restore_count = 4'd3;
    cfg_bus.cpr.sync_count = 4'd3;
    cfg_bus.cpr.loss_count = 4'd4;
    shadow('h020, 'h2_0840);
    shadow('h024, 'h1_FFFF);
    shadow(ADDR_FAIL_CFG, 'h33_1800);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      cfg_bus.sc[sc] = '0;
      cfg_bus.sc[sc].skew = SKEW_W'(SKEW[sc]);
      cfg_bus.sc[sc].soft_scale = SCALE_W'('h20);
      shadow(ADDR_SC_CFG + 'h20 * sc, 'h2000 | SKEW[sc]);
      index_state[sc] = random_range(0, 15);
    end
    configure(3'd0, 8'((1 << NUM_SC) - 1));
    mh_unit_wavg_init(NUM_SC);

    rst_n = 0;
    clock = -1;
    data_in_bus.lane_valid = '0;
    bps_bus.valid = '0;
    adapt_bus.restore = '0;
    adapt_bus.acquiring = '0;
    fo_locked = 1'b0;
    repeat (4) @(negedge clk);
    for (clock = 0; clock < WORDS + PHASE_CLOCK + 4; clock++) begin
      @(negedge clk);
      rst_n = 1;
      if (clock < WORDS) make_word(clock);

      // commits: a handover, then sc 1 disabled and enabled again
      if (clock == HANDOVER_WORD || clock == DISABLE_WORD || clock == ENABLE_WORD) begin
        configure(3'd1, clock == DISABLE_WORD ? 8'((1 << NUM_SC) - 1) & ~8'h2 : 8'((1 << NUM_SC) - 1));
        mh_unit_wavg_commit(clock);
      end
      data_in_bus.marker = 1'b0;
      drive(clock);
      if (clock - DATA_CLOCK == HANDOVER_WORD || clock - DATA_CLOCK == DISABLE_WORD || clock - DATA_CLOCK == ENABLE_WORD)
        data_in_bus.marker = 1'b1;
      if (clock - BLOCK_CLOCK == HANDOVER_WORD || clock - BLOCK_CLOCK == DISABLE_WORD || clock - BLOCK_CLOCK == ENABLE_WORD)
        bps_bus.marker = 1'b1;
      #0.5;
      check(clock);
      step_model(clock);
    end

    // the scenario must have happened
    if (boundaries_failed[1] == 0) error("sc 1 never failed while silent");
    if (NUM_SC > 2 && boundaries_failed[2] == 0) error("sc 2 never failed while noisy");
    if (handed_over == 0) error("the reference never moved to sc 1");
    if (ramp_checks == 0) error("the phase was never measured during the reference's gap");
    if (load_checks == 0) error("the phase was never measured after the restore of every subcarrier");
    $display("tb_align_wavg: largest move of the phase during the reference's gap %0.1f LSB", ramp_largest);
    $display("tb_align_wavg: largest move of the phase after the restore of every subcarrier %0.1f LSB",
             load_largest);
    if (compared < longint'(WORDS) * NUM_SC * NUM_LANES / 2) error($sformatf("only %0d lanes compared", compared));
    finish();
  end

endmodule
