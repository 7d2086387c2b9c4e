module tb_slice
  import mh_pkg::*;
#(
    parameter int NUM_SC = 2,
    parameter bit GAP_SLIP_CASE = 1'b0
);

  import "DPI-C" function void mh_unit_slice_init(input int num_sc);
  import "DPI-C" function void mh_unit_slice_step(
    input int lane_valid[8], input int lane_pilot[8], input int restart[8], input int qualified[8],
    input int live[8], input int sym_re[64], input int sym_im[64], input int phase[32],
    input int soft_scale[8], input int sync_count, input int loss_count, output int out_i[64],
    output int out_q[64], output int out_hard[64], output int kc[16], output int sync[16],
    output int slip[8]);

  localparam int WORDS = 16_384;
  localparam int RING = 64;
  localparam int OUT_DELAY = LAT_SLICE + LAT_BALANCE;
  localparam int STATE_DELAY = 4;
  localparam int SYNC_COUNT = 3;
  localparam int LOSS_COUNT = 4;
  localparam int PILOT_SPACING = 64;
  localparam int NOISE = 6;

  // slips on subcarrier 0: one, two in one direction, one and its reverse
  localparam int NUM_SLIPS = 5;
  localparam int SLIP_WORD[NUM_SLIPS] = '{3000, 5000, 5100, 7000, 7100};
  localparam int SLIP_TURNS[NUM_SLIPS] = '{1, 1, 1, 1, -1};
  localparam int CORRUPT_FIRST = 9000;
  localparam int CORRUPT_LAST = 10_000;
  localparam int RESTART_WORD = 11_000;

  // words without qualified pilots: every subcarrier before lock, and sc 1 after it dies, with the
  // health delays of mh_wavg (three intervals to fail, three to restore, two more to settle)
  localparam int LOCK_WORD = 400;
  localparam int DEAD_FIRST = 10_400;
  localparam int DEAD_LAST = 10_700;
  localparam int HEALTH_WORDS = 48;
  localparam int SETTLE_WORDS = 32;

  localparam string NAME = GAP_SLIP_CASE ? "unit_slice_gap" : "unit_slice";

  // valid gaps on sc 0, over which its source runs on or pauses, and in the gap-slip case four more
  // with a slip at the first pilot after the gap
  localparam int MAX_GAPS = 6;
  localparam int NUM_GAPS = GAP_SLIP_CASE ? MAX_GAPS : 2;
  localparam int GAP_FIRST[MAX_GAPS] = '{12_000, 13_000, 14_000, 14_500, 15_000, 15_500};
  localparam bit GAP_RUNS_ON[MAX_GAPS] = '{1, 0, 1, 0, 1, 0};
  localparam int GAP_TURNS[MAX_GAPS] = '{0, 0, 1, 1, -1, -1};
  localparam int GAP_WORDS = 40;
  localparam int GAP_SLIPS = GAP_SLIP_CASE ? 4 : 0;
  localparam int SETTLE_WORD = 1000;

  logic clk = 0;
  logic rst_n;

  mh_sym_if #(.NUM_SC(NUM_SC)) data_bus ();
  mh_phase_if #(.NUM_SC(NUM_SC)) phase_bus ();
  mh_cfg_if #(.NUM_SC(NUM_SC)) cfg_bus ();
  mh_status_if #(.NUM_SC(NUM_SC)) status_bus ();

  logic [NUM_SC-1:0][NUM_LANES-1:0] out_valid;
  logic [NUM_SC-1:0][NUM_LANES-1:0] out_pilot;
  logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_i;
  logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_q;
  logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][HARD_W-1:0] out_hard;
  logic [NUM_SC-1:0][NUM_POL-1:0][1:0] correction;
  logic [NUM_SC-1:0][NUM_POL-1:0] in_sync;
  logic [NUM_SC-1:0] pilot_qualified;

  mh_slice #(
      .NUM_SC(NUM_SC)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .data_if        (data_bus.sink),
      .phase_if       (phase_bus.sink),
      .cfg_if         (cfg_bus.sink),
      .status_if      (status_bus.slice),
      .pilot_qualified(pilot_qualified),
      .out_valid      (out_valid),
      .out_pilot      (out_pilot),
      .out_i          (out_i),
      .out_q          (out_q),
      .out_hard       (out_hard)
  );

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_probe
    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
      assign correction[sc][pol] = dut.g_sc[sc].u_sc.g_pol[pol].u_pilot.correction;
      assign in_sync[sc][pol] = dut.g_sc[sc].u_sc.g_pol[pol].u_pilot.in_sync;
    end
  end

  always #1 clk = ~clk;

  // stimulus state
  int word;
  int errors;
  int errors_shown = 20;
  int seed = 1;
  bit stop_on_error;
  bit debug = $test$plusargs("DEBUG");
  int stream[NUM_SC];
  int quadrant[NUM_SC][NUM_POL];
  int phase[NUM_SC];
  bit [LFSR_W-1:0] lfsr[NUM_SC][NUM_POL];
  int pilot_offset[NUM_SC];
  int slip_pulses[NUM_SC];
  int startup_pulses[NUM_SC];
  bit lost_sync;
  bit restart_seen;
  int return_slips;
  int dead_correction[NUM_POL];
  bit [NUM_SC-1:0][NUM_POL-1:0] was_in_sync;
  longint compared;

  // model inputs and results, by word
  int lane_valid[8];
  int lane_pilot[8];
  int restart[8];
  int qualified[8];
  int sym_re[64];
  int sym_im[64];
  int phases[32];
  int soft_scale[8];
  int valid_ring[RING][8];
  int pilot_ring[RING][8];
  int i_ring[RING][64];
  int q_ring[RING][64];
  int hard_ring[RING][64];
  int kc_ring[RING][16];
  int sync_ring[RING][16];
  int slip_ring[RING][8];

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function void error(string message);
    errors++;
    if (errors <= errors_shown) $display("ERROR word %0d: %s", word, message);
    if (stop_on_error) finish();
  endfunction

  function void finish();
    $display("tb_slice: %0d symbols compared, %0d slip pulses on sc 0", compared, slip_pulses[0]);
    if (errors == 0) $display("%s PASSED", NAME);
    else $display("%s FAILED with %0d errors", NAME, errors);
    $finish;
  endfunction

  // two LFSR steps, I bit first
  function automatic int next_pilot(int sc, int pol);
    bit [1:0] bits;
    for (int step = 0; step < 2; step++) begin
      bits[1-step] = lfsr[sc][pol][14] ^ lfsr[sc][pol][13];
      lfsr[sc][pol] = {lfsr[sc][pol][13:0], bits[1-step]};
    end
    return int'(bits);
  endfunction

  function automatic int qam_component();
    int levels[4] = '{-3 * QAM_UNIT, -QAM_UNIT, QAM_UNIT, 3 * QAM_UNIT};
    return levels[$urandom % 4];
  endfunction

  function automatic int clamp(int value);
    return value > 2047 ? 2047 : (value < -2048 ? -2048 : value);
  endfunction

  // symbol for the slicer: quadrant rotation by j^q, noise, then rotation by the lane phase
  function automatic void make_symbol(int sc, int pol, int re, int im, output int out_re, output int out_im);
    int rotated;
    real angle = real'(phase[sc]) * 6.283185307179586 / 4096.0;
    real x;
    real y;
    for (int turn = 0; turn < (quadrant[sc][pol] % 4 + 4) % 4; turn++) begin
      rotated = -im;
      im = re;
      re = rotated;
    end
    x = real'(re + random_range(-NOISE, NOISE));
    y = real'(im + random_range(-NOISE, NOISE));
    out_re = clamp(int'($floor(x * $cos(angle) - y * $sin(angle) + 0.5)));
    out_im = clamp(int'($floor(x * $sin(angle) + y * $cos(angle) + 0.5)));
  endfunction

  task automatic drive_word();
    int re;
    int im;
    int bits;
    int index;
    bit gap;
    bit run_on;
    int slot = word % RING;
    for (int sc = 0; sc < NUM_SC_MAX; sc++) begin
      lane_valid[sc] = 0;
      lane_pilot[sc] = 0;
      restart[sc] = 0;
      qualified[sc] = word >= LOCK_WORD;
      soft_scale[sc] = sc == 0 ? 'h20 : 'h45;
    end

    // events
    for (int k = 0; k < NUM_SLIPS; k++) begin
      if (word == SLIP_WORD[k]) begin
        quadrant[0][0] += SLIP_TURNS[k];
        quadrant[0][1] += SLIP_TURNS[k];
      end
    end
    if (word == RESTART_WORD) restart[0] = 1;
    if (NUM_SC > 1 && word >= DEAD_FIRST + HEALTH_WORDS && word < DEAD_LAST + HEALTH_WORDS + SETTLE_WORDS)
      qualified[1] = 0;
    gap = 0;
    run_on = 0;
    for (int k = 0; k < NUM_GAPS; k++) begin
      if (word >= GAP_FIRST[k] && word < GAP_FIRST[k] + GAP_WORDS) begin
        gap = 1;
        run_on = GAP_RUNS_ON[k];
      end
      if (word == GAP_FIRST[k] + GAP_WORDS) begin
        quadrant[0][0] += GAP_TURNS[k];
        quadrant[0][1] += GAP_TURNS[k];
      end
    end

    for (int sc = 0; sc < NUM_SC; sc++) begin
      phase[sc] = (phase[sc] + random_range(-3, 3) + 4096) % 4096;
      lane_valid[sc] = (sc == 1 && $urandom % 32 == 0) ? 0 : 'hF;
      if (sc == 0 && gap) lane_valid[sc] = 0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        phases[sc*4+lane] = phase[sc];
        for (int pol = 0; pol < NUM_POL; pol++) begin
          index = sc * 8 + pol * 4 + lane;
          if (lane_valid[sc] == 0) begin
            if (sc == 0 && run_on && (stream[sc] + lane) % PILOT_SPACING == pilot_offset[sc]) begin
              lane_pilot[sc] |= 1 << lane;
              void'(next_pilot(sc, pol));
            end
            sym_re[index] = random_range(-2048, 2047);
            sym_im[index] = random_range(-2048, 2047);
            continue;
          end
          if ((stream[sc] + lane) % PILOT_SPACING == pilot_offset[sc]) begin
            lane_pilot[sc] |= 1 << lane;
            bits = next_pilot(sc, pol);
            if (sc == 1 && word >= CORRUPT_FIRST && word <= CORRUPT_LAST) bits = int'($urandom % 4);
            re = bits[1] ? -QAM_CORNER : QAM_CORNER;
            im = bits[0] ? -QAM_CORNER : QAM_CORNER;
          end else begin
            re = qam_component();
            im = qam_component();
          end
          make_symbol(sc, pol, re, im, sym_re[index], sym_im[index]);
          if (sc == 1 && word >= DEAD_FIRST && word < DEAD_LAST) begin
            sym_re[index] = random_range(-400, 400);
            sym_im[index] = random_range(-400, 400);
          end
        end
      end
      if (lane_valid[sc] != 0 || (sc == 0 && run_on)) stream[sc] += NUM_LANES;
    end

    // ports, with the commit marker of the end of reset on word 0
    data_bus.marker = word == 0;
    phase_bus.marker = word == 0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      data_bus.lane_valid[sc] = 4'(lane_valid[sc]);
      data_bus.pilot[sc] = 4'(lane_pilot[sc]);
      phase_bus.lane_valid[sc] = 4'(lane_valid[sc]);
      phase_bus.restart[sc] = restart[sc][0];
      pilot_qualified[sc] = qualified[sc][0];
      phase_bus.pilot[sc] = 4'(lane_pilot[sc]);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        data_bus.tag[sc][lane] = TAG_W'(word);
        phase_bus.tag[sc][lane] = TAG_W'(word);
        phase_bus.phase[sc][lane] = PHASE_W'(phases[sc*4+lane]);
        phase_bus.quality[sc][lane] = '0;
        for (int pol = 0; pol < NUM_POL; pol++) begin
          data_bus.data[sc][pol][lane].re = SYM_W'(sym_re[sc*8+pol*4+lane]);
          data_bus.data[sc][pol][lane].im = SYM_W'(sym_im[sc*8+pol*4+lane]);
        end
      end
    end

    mh_unit_slice_step(lane_valid, lane_pilot, restart, qualified, qualified, sym_re, sym_im, phases,
                       soft_scale, SYNC_COUNT, LOSS_COUNT, i_ring[slot], q_ring[slot], hard_ring[slot],
                       kc_ring[slot], sync_ring[slot], slip_ring[slot]);
    valid_ring[slot] = lane_valid;
    pilot_ring[slot] = lane_pilot;
  endtask

  task automatic check_word();
    int out_word = word - OUT_DELAY;
    int state_word = word - STATE_DELAY;
    int slot;
    int index;
    if (state_word >= 0) begin
      slot = state_word % RING;
      for (int sc = 0; sc < NUM_SC; sc++) begin
        for (int pol = 0; pol < NUM_POL; pol++) begin
          if (int'(correction[sc][pol]) != kc_ring[slot][sc*2+pol])
            error($sformatf("word %0d sc %0d pol %0d: correction %0d, model %0d", state_word, sc, pol,
                            correction[sc][pol], kc_ring[slot][sc*2+pol]));
          if (int'(in_sync[sc][pol]) != sync_ring[slot][sc*2+pol])
            error($sformatf("word %0d sc %0d pol %0d: sync %0b, model %0d", state_word, sc, pol, in_sync[sc][pol],
                            sync_ring[slot][sc*2+pol]));
        end
        if (int'(status_bus.slip[sc]) != slip_ring[slot][sc])
          error($sformatf("word %0d sc %0d: slip pulse %0b, model %0d", state_word, sc, status_bus.slip[sc],
                          slip_ring[slot][sc]));
        if (status_bus.slip[sc]) begin
          if (state_word < SETTLE_WORD) startup_pulses[sc]++;
          else slip_pulses[sc]++;
          if (debug)
            $display("slip sc %0d word %0d, sync %b correction %0d %0d, quadrants %0d %0d", sc, state_word,
                     in_sync[sc], correction[sc][0], correction[sc][1], quadrant[sc][0] % 4, quadrant[sc][1] % 4);
        end
      end
      if (state_word > CORRUPT_FIRST && state_word < CORRUPT_LAST && NUM_SC > 1 && in_sync[1] == '0) lost_sync = 1;
      if (state_word >= RESTART_WORD && state_word < RESTART_WORD + 4 && in_sync[0] == '0) restart_seen = 1;
      if (state_word < LOCK_WORD && in_sync != '0) error("sync declared on pilots without signal");
      if (NUM_SC > 1 && state_word == DEAD_FIRST - 1)
        for (int pol = 0; pol < NUM_POL; pol++) dead_correction[pol] = int'(correction[1][pol]);
      if (NUM_SC > 1 && state_word >= DEAD_FIRST + HEALTH_WORDS + 16 &&
          state_word < DEAD_LAST + HEALTH_WORDS + SETTLE_WORDS && (in_sync[1] & ~was_in_sync[1]) != '0)
        error("sc 1 declared sync while its pilots were not qualified");
      was_in_sync = in_sync;
      if (NUM_SC > 1 && state_word >= DEAD_LAST) return_slips += int'(status_bus.slip[1]);
    end
    if (out_word < 0) return;

    slot = out_word % RING;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (out_valid[sc] != 4'(valid_ring[slot][sc])) begin
        error($sformatf("word %0d sc %0d: out_valid 0x%0h, expected 0x%0h", out_word, sc, out_valid[sc],
                        valid_ring[slot][sc]));
        continue;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!out_valid[sc][lane]) continue;
        if (out_pilot[sc][lane] != pilot_ring[slot][sc][lane])
          error($sformatf("word %0d sc %0d lane %0d: out_pilot %0b", out_word, sc, lane, out_pilot[sc][lane]));
        for (int pol = 0; pol < NUM_POL; pol++) begin
          index = sc * 8 + pol * 4 + lane;
          compared++;
          if (int'($signed(out_i[sc][pol][lane])) != i_ring[slot][index] || int'($signed(out_q[sc][pol][lane])) != q_ring[slot][index] ||
              int'(out_hard[sc][pol][lane]) != hard_ring[slot][index])
            error($sformatf("word %0d sc %0d pol %0d lane %0d: expected i %0d q %0d hard %0h, seen i %0d q %0d hard %0h",
                            out_word, sc, pol, lane, i_ring[slot][index], q_ring[slot][index],
                            hard_ring[slot][index], $signed(out_i[sc][pol][lane]),
                            $signed(out_q[sc][pol][lane]), out_hard[sc][pol][lane]));
        end
      end
    end
  endtask

  // configuration
  initial begin
    cfg_bus.fo = '0;
    cfg_bus.adapt = '0;
    cfg_bus.coef = '0;
    cfg_bus.load = '0;
    cfg_bus.cpr = '0;
    cfg_bus.cpr.sync_count = 4'(SYNC_COUNT);
    cfg_bus.cpr.loss_count = 4'(LOSS_COUNT);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      cfg_bus.sc[sc] = '0;
      cfg_bus.sc[sc].enable = 1'b1;
      cfg_bus.sc[sc].soft_scale = SCALE_W'(sc == 0 ? 'h20 : 'h45);
    end
  end

  initial begin
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("ERRORS=%d", errors_shown));
    stop_on_error = $test$plusargs("STOP_ON_ERROR");
    void'($urandom(seed));
    mh_unit_slice_init(NUM_SC);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      pilot_offset[sc] = (17 + 29 * sc) % PILOT_SPACING;
      phase[sc] = random_range(0, 4095);
      for (int pol = 0; pol < NUM_POL; pol++) begin
        lfsr[sc][pol] = LFSR_W'(random_range(1, 32767));
        quadrant[sc][pol] = (sc * 2 + pol * 3 + 1) % 4;
      end
    end

    // random state under reset, then traffic from word 0 in the first clock out of reset
    rst_n = 0;
    word = -1;
    data_bus.lane_valid = '0;
    phase_bus.lane_valid = '0;
    phase_bus.restart = '0;
    phase_bus.pilot = '0;
    pilot_qualified = '0;
    repeat (4) @(negedge clk);
    for (word = 0; word < WORDS; word++) begin
      @(negedge clk);
      rst_n = 1;
      drive_word();
      #0.5;
      check_word();
    end

    // slips, loss and restart
    if (slip_pulses[0] != NUM_SLIPS + GAP_SLIPS)
      error($sformatf("sc 0 counted %0d slips, %0d injected", slip_pulses[0], NUM_SLIPS + GAP_SLIPS));
    for (int sc = 0; sc < NUM_SC; sc++)
      if (startup_pulses[sc] != 0)
        error($sformatf("sc %0d counted %0d slips before word %0d, none injected", sc, startup_pulses[sc], SETTLE_WORD));
    if (NUM_SC > 1 && !lost_sync) error("corrupted pilots on sc 1 never took it out of sync");
    if (!restart_seen) error("the restart on sc 0 did not take it out of sync");
    if (NUM_SC > 1 && return_slips > 1)
      error($sformatf("sc 1 counted %0d slips after its signal returned, at most the one that sets k_c",
                      return_slips));
    for (int pol = 0; pol < NUM_POL && NUM_SC > 1; pol++)
      if (int'(correction[1][pol]) != dead_correction[pol])
        error($sformatf("sc 1 pol %0d: correction %0d at the end, %0d before it died", pol, correction[1][pol],
                        dead_correction[pol]));
    for (int sc = 0; sc < NUM_SC; sc++)
      if (in_sync[sc] != '1) error($sformatf("sc %0d not in sync at the end", sc));
    if (compared < longint'(WORDS) * NUM_SC * NUM_LANES * NUM_POL * 9 / 10)
      error($sformatf("only %0d symbols compared", compared));
    finish();
  end

endmodule
