package mh_tb_pkg;

  import mh_pkg::*;

  // c model
  import "DPI-C" function void mh_chan_init(input int num_sc, input int seed);
  import "DPI-C" function void mh_chan_set(input string name, input real value);
  import "DPI-C" function void mh_chan_set_sc(input int sc, input string name, input real value);
  import "DPI-C" function void mh_chan_word(input int sc, output int valid, output int pilot,
                                            output int in_i[16], output int in_q[16]);
  import "DPI-C" function int mh_chan_noise_only(input int sc);
  import "DPI-C" function void mh_chan_taps(input int sc, output int coef_re[28], output int coef_im[28]);
  import "DPI-C" function real mh_chan_true_phase(input int sc, input int pol);
  import "DPI-C" function void mh_chan_schedule(input int sc, input string name, input int at, input real value);
  import "DPI-C" function real mh_chan_true_phase_at(input int sc, input int symbol);
  import "DPI-C" function int mh_chan_tx_symbol(input int sc, input int pol, input int symbol,
                                                output int level_i, output int level_q);
  import "DPI-C" function void mh_model_init(input int num_sc);
  import "DPI-C" function void mh_model_shadow_reset();
  import "DPI-C" function void mh_model_shadow_write(input int addr, input int data, input int strb);
  import "DPI-C" function void mh_model_datapath_reset();
  import "DPI-C" function void mh_model_commit(input int word, input int load_mask);
  import "DPI-C" function void mh_model_step(input int valid[8], input int pilot[8], input int in_i[128],
                                             input int in_q[128], output int out_valid[8],
                                             output int out_pilot[8], output int out_i[64],
                                             output int out_q[64], output int out_hard[64],
                                             output int fo_locked, output int fo_freq);
  import "DPI-C" function int mh_model_probe(input string name, input int word, input int sc, input int pol,
                                             input int lane);
  import "DPI-C" function int mh_model_read(input int addr, input int word);
  import "DPI-C" function int mh_tb_model_lag();

  // register header
  import "DPI-C" function int mh_hdr_reg_count();
  import "DPI-C" function int mh_hdr_reg_addr(input int index, input int sc, input int row, input int tap);
  import "DPI-C" function int mh_hdr_reg_reset(input int index, input int num_sc, input int row, input int tap);

  localparam int RING = 128;
  localparam int STATUS_DELAY = 19;
  localparam int NUM_COEF = NUM_ROWS * NUM_TAPS;
  localparam int APB_TIMEOUT = 64;
  localparam real TWO_PI = 6.283185307179586;

  // clocks from a word at the input to its value on the probes
  localparam int PROBE_NCO_CLOCK = LAT_EQ + LAT_FO;
  localparam int PROBE_WEIGHT_CLOCK = LAT_EQ + LAT_FO + LAT_BPS + LAT_ALIGN_PHASE + 1;
  localparam int PROBE_PHASE_CLOCK = LAT_EQ + LAT_FO + LAT_BPS + LAT_ALIGN_PHASE + LAT_WAVG - 1;
  localparam int PROBE_PILOT_CLOCK = LAT_TOTAL - LAT_BALANCE - 2;

  localparam int WEIGHT_ONE = 1 << WEIGHT_FRAC;
  localparam int WEIGHT_RAMP_BITS = 4;
  localparam int ZERO_WEIGHT_GRACE = 2 * PILOT_PERIOD_WORDS + 49;
  localparam int PHASE_STEP_LIMIT = 64;
  localparam int PHASE_MEAN_WORDS = 4 * PILOT_PERIOD_WORDS;
  localparam int PHASE_SETTLE_WORDS = ZERO_WEIGHT_GRACE;
  localparam int HOLD_WINDOW_LAG = 13;
  localparam int LOCK_PROBE_LAG = 12;
  localparam int CHAIN_WORDS = 512;
  localparam real CHANNEL_SYMBOL_RATE = 1.8e9;
  localparam int REACQUIRE_WORDS = 400;
  localparam int ACQUIRE_WORDS = 400;
  localparam int SETTLE_WORDS = 3000;

  // register map
  localparam int ADDR_ID = 'h000;
  localparam int ADDR_COMMIT = 'h004;
  localparam int ADDR_STATUS = 'h008;
  localparam int ADDR_SC_ENABLE = 'h00C;
  localparam int ADDR_REF_CFG = 'h010;
  localparam int ADDR_FO_GAIN = 'h014;
  localparam int ADDR_FO_LOCK_CFG = 'h018;
  localparam int ADDR_FO_FREQ = 'h01C;
  localparam int ADDR_WAVG_CFG = 'h020;
  localparam int ADDR_OUTLIER_QUAL = 'h024;
  localparam int ADDR_FAIL_CFG = 'h028;
  localparam int ADDR_PILOT_CFG = 'h02C;
  localparam int ADDR_ADAPT_STEP = 'h030;
  localparam int ADDR_CMA_RADIUS = 'h034;
  localparam int ADDR_CMA_SWITCH = 'h038;
  localparam int ADDR_DEGEN_CFG = 'h03C;
  localparam int ADDR_COUNT_CLEAR = 'h040;
  localparam int ADDR_SC_BASE = 'h100;
  localparam int SC_STRIDE = 'h20;
  localparam int SC_CFG = 'h00;
  localparam int SC_STATE = 'h04;
  localparam int SC_SNR = 'h08;
  localparam int SC_WEIGHT = 'h0C;
  localparam int SC_SLIPS = 'h10;
  localparam int SC_RESEEDS = 'h14;
  localparam int SC_OFFSET = 'h18;
  localparam int ADDR_TAP_BASE = 'h400;
  localparam int ADDR_ADAPTED_BASE = 'h800;

  localparam bit [31:0] FO_LOCK_BIT = 32'h1;
  localparam bit [31:0] COMMIT_PENDING_BIT = 32'h2;
  localparam bit [31:0] PHASE_VALID_BIT = 32'h4;
  localparam bit [31:0] REFERENCE_FIELD = 32'h70;
  localparam bit [31:0] SC_FAILED_BIT = 32'h10;
  localparam bit [31:0] SC_SYNC_BITS = 32'hC0;
  localparam bit [31:0] SC_REFERENCE_BIT = 32'h100;

  typedef enum int {
    REG_NONE,
    REG_RW,
    REG_RO,
    REG_WO,
    REG_COMMIT
  } reg_kind_e;

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_phase_e;

  function automatic int sc_addr(int sc, int offset);
    return ADDR_SC_BASE + SC_STRIDE * sc + offset;
  endfunction

  function automatic int tap_addr(int sc, int row, int tap);
    return ADDR_TAP_BASE + 'h80 * sc + 'h20 * row + 4 * tap;
  endfunction

  function automatic bit [31:0] tap_word(int re, int im);
    bit [31:0] word = '0;
    word[11:0] = re[11:0];
    word[27:16] = im[11:0];
    return word;
  endfunction

  function automatic bit [31:0] identity_tap(int row, int tap);
    return ((row == ROW_XX || row == ROW_YY) && tap == CENTER_TAP) ? tap_word(COEF_ONE, 0) : '0;
  endfunction

  function automatic int sext(bit [31:0] value, int bits);
    return int'(value << (32 - bits)) >>> (32 - bits);
  endfunction

  // phase difference reduced to the nearest quarter turn, -512 to 511
  function automatic int quarter_distance(int difference);
    return ((difference % QUARTER_TURN + QUARTER_TURN + QUARTER_TURN / 2) % QUARTER_TURN) - QUARTER_TURN / 2;
  endfunction

  function automatic int phase_word(real radians);
    int value = int'($floor(radians / TWO_PI * 4096.0 + 0.5));
    return ((value % 4096) + 4096) % 4096;
  endfunction

  // gray code of one component to its level -3, -1, 1 or 3
  function automatic int gray_level(bit [1:0] code);
    case (code)
      2'b00: return -3;
      2'b01: return -1;
      2'b11: return 1;
      default: return 3;
    endcase
  endfunction

  class mh_rng;
    bit [63:0] state;

    function new(int unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed};
      void'(next());
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int range(int low, int high);
      return low + int'(next() % (high - low + 1));
    endfunction

    function real uniform();
      return real'(next()) / 4294967296.0;
    endfunction
  endclass

  class mh_apb_item;
    bit write;
    int addr;
    bit [31:0] data;
    bit [3:0] strb;
    bit [31:0] rdata;
    bit slverr;
    bit done;
    int wait_states;
    int done_word;
    longint done_cycle;

    function new(bit write, int addr, bit [31:0] data, bit [3:0] strb);
      this.write = write;
      this.addr = addr;
      this.data = data;
      this.strb = strb;
    endfunction
  endclass

  // register map and shadow mirror
  class mh_regs;
    int num_sc;
    bit [31:0] shadow[int];
    bit [31:0] reset_values[int];
    bit [31:0] global_mask[int];

    function new(int num_sc);
      int addr;
      this.num_sc = num_sc;
      global_mask[ADDR_SC_ENABLE] = (32'h1 << num_sc) - 1;
      global_mask[ADDR_REF_CFG] = 32'h7;
      global_mask[ADDR_FO_GAIN] = 32'hFFFF;
      global_mask[ADDR_FO_LOCK_CFG] = 32'hFFFF_FFFF;
      global_mask[ADDR_WAVG_CFG] = 32'hF_1FFF;
      global_mask[ADDR_OUTLIER_QUAL] = 32'h1_FFFF;
      global_mask[ADDR_FAIL_CFG] = 32'hFF_FFFF;
      global_mask[ADDR_PILOT_CFG] = 32'hFF;
      global_mask[ADDR_ADAPT_STEP] = 32'hFFF;
      global_mask[ADDR_CMA_RADIUS] = 32'hFFFF;
      global_mask[ADDR_CMA_SWITCH] = 32'hFF_FFFF;
      global_mask[ADDR_DEGEN_CFG] = 32'hFFF;

      // reset values of every mapped instance, from the header
      for (int index = 0; index < mh_hdr_reg_count(); index++)
        for (int sc = 0; sc < num_sc; sc++)
          for (int row = 0; row < NUM_ROWS; row++)
            for (int tap = 0; tap < NUM_TAPS; tap++) begin
              addr = mh_hdr_reg_addr(index, sc, row, tap);
              if (kind(addr) != REG_NONE) reset_values[addr] = mh_hdr_reg_reset(index, num_sc, row, tap);
            end
    endfunction

    function void reset();
      shadow.delete();
    endfunction

    function reg_kind_e kind(int addr);
      int relative;
      int sc;
      int offset;
      if (addr % 4 != 0 || addr < 0 || addr >= 'h1000) return REG_NONE;
      if (addr < ADDR_SC_BASE) begin
        case (addr)
          ADDR_ID, ADDR_STATUS, ADDR_FO_FREQ: return REG_RO;
          ADDR_COMMIT: return REG_COMMIT;
          ADDR_COUNT_CLEAR: return REG_WO;
          default: return global_mask.exists(addr) ? REG_RW : REG_NONE;
        endcase
      end
      if (addr < ADDR_SC_BASE + SC_STRIDE * NUM_SC_MAX) begin
        sc = (addr - ADDR_SC_BASE) / SC_STRIDE;
        offset = (addr - ADDR_SC_BASE) % SC_STRIDE;
        if (sc >= num_sc) return REG_NONE;
        if (offset == SC_CFG) return REG_RW;
        if (offset <= SC_OFFSET) return REG_RO;
        return REG_NONE;
      end
      if (addr >= ADDR_TAP_BASE && addr < 'hC00) begin
        relative = addr % 'h400;
        if (relative / 'h80 >= num_sc || (relative % 'h20) / 4 == NUM_TAPS) return REG_NONE;
        return addr < ADDR_ADAPTED_BASE ? REG_RW : REG_RO;
      end
      return REG_NONE;
    endfunction

    function bit is_error(int addr, bit write);
      reg_kind_e k = kind(addr);
      return k == REG_NONE || (k == REG_RO && write);
    endfunction

    function bit [31:0] reset_value(int addr);
      return reset_values.exists(addr) ? reset_values[addr] : '0;
    endfunction

    function bit [31:0] write_mask(int addr);
      if (global_mask.exists(addr)) return global_mask[addr];
      if (addr >= ADDR_SC_BASE && addr < ADDR_TAP_BASE) return 32'h3_FF3F;
      return 32'h0FFF_0FFF;
    endfunction

    function bit [31:0] get(int addr);
      return shadow.exists(addr) ? shadow[addr] : reset_value(addr);
    endfunction

    function void write(int addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] bytes;
      if (kind(addr) != REG_RW) return;
      for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{strb[b]}};
      bytes &= write_mask(addr);
      shadow[addr] = (get(addr) & ~bytes) | (data & bytes);
    endfunction

    function bit [31:0] tap(int sc, int row, int tap_index);
      return get(tap_addr(sc, row, tap_index));
    endfunction
  endclass

  class mh_word;
    int valid[8];
    int pilot[8];
    int in_i[128];
    int in_q[128];
    bit [7:0] signal;
  endclass

  class mh_outputs;
    int valid[8];
    int pilot[8];
    int out_i[64];
    int out_q[64];
    int hard[64];
    int fo_locked;
    int fo_freq;
  endclass

  // stimulus from the channel model
  class mh_source;
    int num_sc;
    mh_rng rng;
    bit [7:0] silent;
    bit [7:0] probe;
    int chan_i[16];
    int chan_q[16];
    int chan_words[NUM_SC_MAX];
    int chan_base[NUM_SC_MAX];
    bit was_running;

    function new(int num_sc, mh_rng rng);
      this.num_sc = num_sc;
      this.rng = rng;
      silent = '0;
      probe = '0;
    endfunction

    function void new_channel(int seed);
      mh_chan_init(num_sc, seed);
      chan_words = '{default: 0};
      chan_base = '{default: 0};
    endfunction

    function int junk_pilot();
      int lane = rng.range(0, 7);
      return lane < 4 ? (1 << lane) : 0;
    endfunction

    function void junk(mh_word word, int sc, bit valid, bit strobe);
      word.valid[sc] = int'(valid);
      word.pilot[sc] = strobe ? junk_pilot() : 0;
      for (int s = 0; s < 16; s++) begin
        word.in_i[sc*16+s] = rng.range(-512, 511);
        word.in_q[sc*16+s] = rng.range(-512, 511);
      end
    endfunction

    // Words outside datapath reset come from the channel unless the subcarrier is silent. Silent
    // and in-reset words carry random samples so that the zeroing of invalid input is exercised.
    // A silent source has paused, so it sends no pilot strobe, while the datapath ignores the
    // random strobes of words in reset.
    function void next(bit running, mh_word word);
      int valid;
      int pilot;
      // The channel keeps its own word count through a datapath reset, while the testbench counts
      // again from word 0, so the channel word of word 0 is kept for the phase lookups.
      if (running && !was_running) chan_base = chan_words;
      was_running = running;
      word.signal = '0;
      for (int sc = 0; sc < NUM_SC_MAX; sc++) begin
        if (sc >= num_sc) begin
          word.valid[sc] = 0;
          word.pilot[sc] = 0;
          for (int s = 0; s < 16; s++) begin
            word.in_i[sc*16+s] = 0;
            word.in_q[sc*16+s] = 0;
          end
        end else if (!running) begin
          junk(word, sc, rng.next() % 2 == 1, 1);
        end else if (silent[sc] && !probe[sc]) begin
          junk(word, sc, 0, 0);
        end else begin
          mh_chan_word(sc, valid, pilot, chan_i, chan_q);
          chan_words[sc]++;
          word.valid[sc] = probe[sc] ? 1 : valid;
          word.signal[sc] = word.valid[sc] != 0 && mh_chan_noise_only(sc) == 0;
          word.pilot[sc] = pilot;
          for (int s = 0; s < 16; s++) begin
            word.in_i[sc*16+s] = chan_i[s];
            word.in_q[sc*16+s] = chan_q[s];
          end
        end
      end
      if (running) probe = '0;
    endfunction
  endclass

  // fixed-point chain, one word per clock
  class mh_model_stepper;
    int lag;
    int last_output;
    mh_outputs ring[RING];
    mh_outputs discard;

    function new(int num_sc);
      mh_model_init(num_sc);
      lag = mh_tb_model_lag();
      last_output = -1;
      foreach (ring[n]) ring[n] = new();
      discard = new();
    endfunction

    function void restart();
      mh_model_datapath_reset();
      last_output = -1;
    endfunction

    // stepping input word n returns output word n - lag and the loop state after it
    function void step(int word, mh_word in_word);
      mh_outputs result = word < lag ? discard : ring[(word-lag)%RING];
      mh_model_step(in_word.valid, in_word.pilot, in_word.in_i, in_word.in_q, result.valid,
                    result.pilot, result.out_i, result.out_q, result.hard, result.fo_locked,
                    result.fo_freq);
      if (word >= lag) last_output = word - lag;
    endfunction

    function bit ready(int word);
      return word >= 0 && word <= last_output && word > last_output - RING;
    endfunction

    function mh_outputs output_word(int word);
      return ring[word%RING];
    endfunction

    // loop state reported by a status read completing in the clock of the given word
    function void status(int word, output int locked, output int freq);
      locked = 0;
      freq = 0;
      if (word - STATUS_DELAY >= 0) begin
        locked = mh_model_probe("locked", word - STATUS_DELAY, 0, 0, 0);
        freq = mh_model_probe("loop_f", word - STATUS_DELAY, 0, 0, 0) >>> 8;
      end
    endfunction
  endclass

  // Lane validity and pilot flags predicted from the input words, the committed skews and
  // enables, independently of the C model.
  class mh_lane_predictor;
    int num_sc;
    bit [3:0] input_pilot[8][RING];
    bit input_valid[8][RING];
    bit input_signal[8][RING];
    int skew_word[8][$];
    int skew_value[8][$];
    int enable_word[$];
    bit [7:0] enable_value[$];

    function new(int num_sc);
      this.num_sc = num_sc;
    endfunction

    function void restart(int skew[8], bit [7:0] enable);
      for (int sc = 0; sc < NUM_SC_MAX; sc++) begin
        skew_word[sc].delete();
        skew_value[sc].delete();
        skew_word[sc].push_back(0);
        skew_value[sc].push_back(skew[sc]);
      end
      enable_word.delete();
      enable_value.delete();
      enable_word.push_back(0);
      enable_value.push_back(enable);
    endfunction

    function void commit(int word, int skew[8], bit [7:0] enable);
      for (int sc = 0; sc < NUM_SC_MAX; sc++) begin
        if (skew_value[sc][$] != skew[sc]) begin
          skew_word[sc].push_back(word);
          skew_value[sc].push_back(skew[sc]);
        end
      end
      if (enable_value[$] != enable) begin
        enable_word.push_back(word);
        enable_value.push_back(enable);
      end
    endfunction

    function void record(int word, mh_word in_word);
      for (int sc = 0; sc < NUM_SC_MAX; sc++) begin
        input_valid[sc][word%RING] = in_word.valid[sc] != 0;
        input_signal[sc][word%RING] = in_word.signal[sc];
        input_pilot[sc][word%RING] = in_word.valid[sc] != 0 ? 4'(in_word.pilot[sc]) : 4'h0;
      end
    endfunction

    // input symbol at output position 4o + l of output word o, or -1 for none
    function int source_symbol(int out_word, int sc, int lane);
      int position = 4 * out_word + lane;
      int regime;
      int symbol;
      if (out_word < 0) return -1;
      regime = skew_word[sc].size() - 1;
      while (regime > 0 && position < 4 * skew_word[sc][regime] + skew_value[sc][regime-1]) regime--;
      symbol = position - skew_value[sc][regime];
      if (symbol < 0 || (regime > 0 && symbol < 4 * skew_word[sc][regime])) return -1;
      return symbol;
    endfunction

    // symbols of the channel, not lost and not noise, on an enabled subcarrier in an aligned word
    function bit carries_signal(int out_word);
      int symbol;
      for (int sc = 0; sc < num_sc; sc++) begin
        if (!enabled(out_word, sc)) continue;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          symbol = source_symbol(out_word, sc, lane);
          if (symbol >= 0 && input_signal[sc][(symbol/4)%RING]) return 1;
        end
      end
      return 0;
    endfunction

    function bit enabled(int out_word, int sc);
      int e = enable_word.size() - 1;
      while (e > 0 && enable_word[e] > out_word) e--;
      return enable_value[e][sc];
    endfunction

    function void predict(int out_word, int sc, int lane, output bit valid, output bit pilot);
      int symbol = source_symbol(out_word, sc, lane);
      int source_word;
      valid = 0;
      pilot = 0;
      if (symbol < 0 || !enabled(out_word, sc)) return;
      source_word = symbol / 4;
      valid = input_valid[sc][source_word%RING];
      pilot = input_pilot[sc][source_word%RING][symbol%4];
    endfunction
  endclass

  typedef class mh_env;

  // Decisions against the transmitted symbols, judged per output word and polarization. A word
  // whose decisions fit a rotated copy better sits in another quadrant. Such a run must end within
  // one pilot interval (64 symbols), because a slip is corrected at the first pilot after it.
  class mh_symbol_checker;
    mh_env env;
    bit active;
    int start_word;
    int run[8][NUM_POL];
    longint judged[8];
    longint wrong[8];
    longint runs[8];
    longint symbols[8];
    longint symbol_errors[8];
    int ignore_first[8][$];
    int ignore_last[8][$];

    function new(mh_env env);
      this.env = env;
    endfunction

    // input words that carry no signal, and the reacquisition after them
    function void ignore(int sc, int first_word, int last_word);
      ignore_first[sc].push_back(first_word);
      ignore_last[sc].push_back(last_word);
    endfunction

    function bit ignored(int sc, int word);
      foreach (ignore_first[sc][k]) if (word >= ignore_first[sc][k] && word <= ignore_last[sc][k]) return 1;
      return 0;
    endfunction

    function void judge(int out_word, mh_outputs seen);
      int hits[4];
      int count;
      int symbol;
      int tx_i;
      int tx_q;
      int rotated_i;
      int rotated_q;
      int level_i;
      int level_q;
      int best;
      int index;
      if (!active || out_word < start_word) return;
      for (int sc = 0; sc < env.num_sc; sc++) begin
        for (int pol = 0; pol < NUM_POL; pol++) begin
          hits = '{default: 0};
          count = 0;
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (!seen.valid[sc][lane]) continue;
            symbol = env.predictor.source_symbol(out_word, sc, lane);
            if (symbol < 0 || ignored(sc, symbol / 4) || mh_chan_tx_symbol(sc, pol, symbol, tx_i, tx_q) == 0) continue;
            index = sc * 8 + pol * 4 + lane;
            level_i = gray_level(seen.hard[index][3:2]);
            level_q = gray_level(seen.hard[index][1:0]);
            count++;
            for (int turn = 0; turn < 4; turn++) begin
              if (level_i == tx_i && level_q == tx_q) hits[turn]++;
              rotated_i = -tx_q;
              rotated_q = tx_i;
              tx_i = rotated_i;
              tx_q = rotated_q;
            end
          end
          if (count == 0) continue;
          symbols[sc] += count;
          symbol_errors[sc] += count - hits[0];
          judged[sc]++;
          best = 0;
          for (int turn = 1; turn < 4; turn++) if (hits[turn] > hits[best]) best = turn;
          if (best == 0) begin
            if (run[sc][pol] > 0) runs[sc]++;
            run[sc][pol] = 0;
            continue;
          end
          wrong[sc]++;
          if (++run[sc][pol] == PILOT_PERIOD_WORDS + 2)
            env.error($sformatf("sc %0d pol %0d: decisions %0d quarter turns off for more than %0d words, up to output word %0d",
                                sc, pol, best, PILOT_PERIOD_WORDS + 1, out_word));
        end
      end
    endfunction

    function real error_rate(int sc);
      return symbols[sc] == 0 ? 0.0 : real'(symbol_errors[sc]) / real'(symbols[sc]);
    endfunction
  endclass

  // Weight sum, zero weights, the pilot state and the common phase against the channel across
  // drops, restores and handovers. Probes of aligned word m are read in clock m + 23 (weights in
  // use, reference), m + 28 (common phase, failed flags, offsets) and m + 33 (pilot state), and
  // compared with the model once it has stepped past word m.
  class mh_invariants;
    mh_env env;
    lane_phase_t nco_phase[RING];
    bit phase_valid[RING];
    int deviation[RING];
    bit deviation_valid[RING];
    bit [WEIGHT_W+3:0] seen_weight[RING][8];
    int seen_reference[RING];
    int seen_phase[RING][NUM_LANES];
    bit seen_failed[RING][8];
    int seen_offset[RING][8];
    int seen_correction[RING][8][NUM_POL];
    bit seen_sync[RING][8][NUM_POL];
    bit [WEIGHT_W+3:0] last_weight[8];
    int last_reference;
    int zero_clocks[8];
    int measure_word;
    int baseline;
    bit baseline_valid;
    int largest_step;
    int events;
    int wraps;
    int last_lane3;
    longint weight_checks;
    longint phase_checks;
    bit holding;
    bit hold_pending;
    bit hold_checked;
    int hold_check_word;
    bit carried;
    bit trace_events;
    int held_events;
    longint failed_clocks[8];
    int hold_first;
    int hold_last;
    int hold_baseline;
    bit hold_baseline_valid;
    bit hold_failed;
    int hold_largest;
    longint hold_checks;
    bit step_against_channel = 1;
    bit step_in_place;
    bit only_step_errors;
    int sc_deviation[RING][8];
    longint frequency[RING];
    longint baseline_frequency;
    bit sc_deviation_valid[RING][8];
    bit [7:0] commit_moved[int];
    bit [7:0] commit_reloaded[int];
    bit [7:0] in_place;
    bit carrier_kept;
    int carrier;
    int start_weight[8];
    int place_baseline[8];
    bit [7:0] place_baseline_valid;
    int last_offset[8];
    int unmeasured;
    int unbased;
    int closed_chains;
    int chains;
    int chain_first;
    bit chain_based;
    int place_last;
    real channel_drift_hz;
    int hold_first_word;
    int release_sc;
    int reinit_word[8];
    int reinit_own[8];
    bit [7:0] reinit_own_valid;
    int reinit_truth[8];
    bit [7:0] reinit_truth_valid;
    int change_word[8][4];
    int raw_deviation[RING];
    bit raw_valid[RING];
    int hold_words;
    int hold_signal_words;
    bit hold_with_signal;
    int signal_holds;
    int open_hold;
    int unmeasured_holds;
    bit signal_chain;
    bit [7:0] chain_moved;
    bit saved_based;
    int saved_baseline;
    bit saved_baseline_valid;
    bit [7:0] saved_in_place;
    int saved_place_baseline[8];
    bit [7:0] saved_place_baseline_valid;
    int saved_start_weight[8];
    int saved_carrier;
    bit saved_carrier_kept;
    int saved_place_last;
    longint saved_baseline_frequency;
    bit [7:0] saved_moved;
    int trace_first = -1;
    int trace_last = -1;

    function new(mh_env env);
      this.env = env;
      trace_events = $test$plusargs("TRACE_EVENTS");
      void'($value$plusargs("TRACE_FIRST=%d", trace_first));
      void'($value$plusargs("TRACE_LAST=%d", trace_last));
      only_step_errors = $test$plusargs("ONLY_STEP_ERRORS");
      restart();
    endfunction

    function void restart();
      measure_word = -1;
      hold_first = -1;
      hold_last = -1;
      hold_baseline_valid = 0;
      baseline_valid = 0;
      last_reference = -1;
      last_lane3 = -1;
      foreach (deviation_valid[n]) deviation_valid[n] = 0;
      foreach (sc_deviation_valid[n]) sc_deviation_valid[n] = '{default: 0};
      commit_moved.delete();
      commit_reloaded.delete();
      reinit_own_valid = '0;
      reinit_truth_valid = '0;
      reinit_word = '{default: -1};
      holding = 0;
      hold_pending = 0;
      hold_checked = 0;
      hold_check_word = -1;
      hold_words = 0;
      hold_signal_words = 0;
      hold_with_signal = 0;
      open_hold = -1;
      signal_chain = 0;
      saved_based = 0;
      carried = 0;
      hold_first_word = -1;
      release_sc = -1;
      foreach (change_word[sc, k]) change_word[sc][k] = -1;
      foreach (raw_valid[n]) raw_valid[n] = 0;
      last_offset = '{default: -1};
      for (int sc = 0; sc < NUM_SC_MAX; sc++) begin
        last_weight[sc] = '0;
        zero_clocks[sc] = 0;
      end
    endfunction

    // The common phase must stay where it was at aligned word `first` until aligned word
    // `last`, also while nothing changes any weight.
    function void hold_phase(int first, int last);
      hold_first = first;
      hold_last = last;
      hold_baseline_valid = 0;
      hold_failed = 0;
      hold_largest = 0;
      hold_checks = 0;
    endfunction

    // mean deviation over the last words, relative to the latest one
    function bit window_mean(int word, output int mean);
      int sum = 0;
      int anchor = deviation[word%RING];
      for (int n = word - PHASE_MEAN_WORDS + 1; n <= word; n++) begin
        if (n < 0 || !deviation_valid[n%RING]) return 0;
        sum += quarter_distance(deviation[n%RING] - anchor);
      end
      mean = anchor + sum / PHASE_MEAN_WORDS;
      return 1;
    endfunction

    // Common phase of an aligned word against the channel phase of one subcarrier (0 unless the
    // test picks another), less the NCO phase applied to the same symbol, averaged over the lanes
    // modulo a quarter turn. Words without any valid input carry no phase to compare.
    // A test that changes the skew of subcarrier 0 picks another one, because the oscillator
    // phase that subcarrier 0 carries jumps with its own skew while the common phase does not.
    function bit word_deviation(int aligned, output int value);
      return channel_deviation(aligned, env.truth_sc, value);
    endfunction

    function bit channel_deviation(int aligned, int truth, output int value);
      int symbol;
      int source_word;
      int count = 0;
      int sum = 0;
      int anchor = 0;
      int difference;
      bit any_valid;
      for (int l = 0; l < NUM_LANES; l++) begin
        symbol = env.predictor.source_symbol(aligned, truth, l);
        if (symbol < 0) continue;
        source_word = symbol / 4;
        any_valid = 0;
        for (int sc = 0; sc < env.num_sc; sc++) any_valid |= env.predictor.input_valid[sc][source_word%RING];
        if (!any_valid) continue;
        difference = int'(env.vif.common_phase[l]) - phase_word(mh_chan_true_phase_at(truth, symbol + 4 * env.source.chan_base[truth])) +
                     int'(nco_phase[source_word%RING][symbol%4]);
        if (count == 0) anchor = difference;
        sum += quarter_distance(difference - anchor);
        count++;
      end
      if (count == 0) return 0;
      value = quarter_distance(anchor + sum / count);
      return 1;
    endfunction

    function void check(int word);
      int nco_word = word - PROBE_NCO_CLOCK;
      int weight_word = word - PROBE_WEIGHT_CLOCK;
      int phase_index = word - PROBE_PHASE_CLOCK;
      int pilot_word = word - PROBE_PILOT_CLOCK;
      int mean;
      int step;
      longint sum;
      bit event_seen;
      bit [WEIGHT_W+3:0] previous_weight[8];
      int previous_reference;
      int model_word = word - (env.model.lag + 1 > PROBE_PILOT_CLOCK ? env.model.lag + 1 : PROBE_PILOT_CLOCK);

      if (nco_word >= 0) nco_phase[nco_word%RING] = env.vif.nco_phase;

      // weights in use and the reference
      if (weight_word >= 0) begin
        sum = 0;
        event_seen = 0;
        previous_weight = last_weight;
        previous_reference = last_reference;
        for (int sc = 0; sc < env.num_sc; sc++) begin
          seen_weight[weight_word%RING][sc] = env.vif.weight[sc];
          sum += longint'(env.vif.weight[sc]);
          if ((env.vif.weight[sc] == 0) != (last_weight[sc] == 0)) event_seen = 1;
          last_weight[sc] = env.vif.weight[sc];
          if (env.vif.failed[sc] || !env.predictor.enabled(weight_word, sc)) zero_clocks[sc]++;
          else zero_clocks[sc] = 0;
          if (zero_clocks[sc] > ZERO_WEIGHT_GRACE && env.vif.weight[sc] != 0)
            env.error($sformatf("sc %0d: weight %0d while %s for %0d clocks", sc, env.vif.weight[sc],
                                env.vif.failed[sc] ? "failed" : "disabled", zero_clocks[sc]));
        end
        weight_checks++;
        if (sum != 0 && sum != longint'(WEIGHT_ONE) << WEIGHT_RAMP_BITS)
          env.error($sformatf("aligned word %0d: weights in use sum to %0d", weight_word, sum));
        if (env.vif.weights_zero != (sum == 0))
          env.error($sformatf("aligned word %0d: all-zero flag %0b with a weight sum of %0d", weight_word,
                              env.vif.weights_zero, sum));
        phase_valid[weight_word%RING] = sum != 0;
        seen_reference[weight_word%RING] = int'(env.vif.reference_sc);
        if (last_reference >= 0 && int'(env.vif.reference_sc) != last_reference) event_seen = 1;
        last_reference = int'(env.vif.reference_sc);
        if (event_seen && trace_events) begin
          string weights = "";
          for (int sc = 0; sc < env.num_sc; sc++)
            weights = {weights, $sformatf(" %0d%s", env.vif.weight[sc], env.vif.failed[sc] ? "f" : "")};
          env.note($sformatf("aligned word %0d: weights%s, reference %0d", weight_word, weights, env.vif.reference_sc));
        end
        if (step_in_place && commit_moved.exists(weight_word) && (commit_moved[weight_word] | commit_reloaded[weight_word]) != 0)
          event_seen = 1;
        // Changes closer together than the settling time join one chain, measured after the last.
        // A chain is closed once it would end more than CHAIN_WORDS after its baseline, on the
        // window just before the change, which then opens the next chain on the same window.
        if (event_seen) begin
          events++;
          if (measure_word >= 0 && chain_based && weight_word + PHASE_SETTLE_WORDS + PHASE_MEAN_WORDS - chain_first > CHAIN_WORDS) begin
            closed_chains++;
            measure_word = -1;
            measure_chain(phase_index);
          end
          if (measure_word < 0 || !chain_based) take_baseline(weight_word, phase_index, previous_weight, previous_reference);
          measure_word = weight_word + PHASE_SETTLE_WORDS + PHASE_MEAN_WORDS;
        end
        if (step_in_place && measure_word >= 0) follow_place(weight_word);
        if (step_in_place && holding && saved_based) follow_saved(weight_word);
      end

      // The model tells whether the common phase held, and which subcarrier took it up after.
      // Holds are followed across chains, because a release can come long after the drop.
      if (model_word >= 0 && carried) begin
        if (phase_held(model_word)) begin
          if (!holding) begin
            holding = 1;
            hold_first_word = model_word;
            hold_words = 0;
            hold_signal_words = 0;
            hold_with_signal = env.predictor.carries_signal(model_word);
            save_chain(model_word);
            if (trace_events) env.note($sformatf("aligned word %0d: the common phase holds", model_word));
            for (int sc = 0; sc < env.num_sc; sc++)
              for (int k = 3; k >= 0; k--)
                if (change_word[sc][k] >= hold_first_word && (reinit_word[sc] < hold_first_word || change_word[sc][k] < reinit_word[sc]))
                  reinit_word[sc] = change_word[sc][k];
          end
          hold_words++;
          if (env.predictor.carries_signal(model_word)) hold_signal_words++;
        end else if (holding) begin
          holding = 0;
          hold_pending = 1;
          release_sc = carrier_of(model_word);
          if (!hold_with_signal && !reinitialized() && !named_window(hold_first_word, model_word) && open_hold < 0)
            open_hold = hold_first_word;
          if (!hold_with_signal)
            env.note($sformatf("aligned word %0d: sc %0d takes the common phase up after a hold from word %0d that began without signal, signal in %0d of its %0d words",
                               model_word, release_sc, hold_first_word, hold_signal_words, hold_words));
          if (hold_with_signal) begin
            hold_pending = 0;
            signal_holds++;
            restore_chain(model_word);
          end else if (reinitialized()) begin
            hold_pending = 0;
            hold_check_word = model_word + PHASE_MEAN_WORDS - 1;
            reinit_truth_valid[release_sc] = raw_window_mean(model_word - HOLD_WINDOW_LAG, PILOT_PERIOD_WORDS,
                                                             reinit_truth[release_sc]);
            reinit_own_valid[release_sc] = step_in_place &&
                                           sc_window_mean(release_sc, model_word - HOLD_WINDOW_LAG, PILOT_PERIOD_WORDS,
                                                          reinit_own[release_sc]);
          end
        end
      end

      // pilot state after the pilots of an output word
      if (pilot_word >= 0) begin
        for (int sc = 0; sc < env.num_sc; sc++) begin
          for (int pol = 0; pol < NUM_POL; pol++) begin
            seen_correction[pilot_word%RING][sc][pol] = int'(env.vif.correction[sc][pol]);
            seen_sync[pilot_word%RING][sc][pol] = env.vif.pilot_sync[sc][pol];
          end
        end
      end
      compare_model(word - (env.model.lag + 1 > PROBE_PILOT_CLOCK ? env.model.lag + 1 : PROBE_PILOT_CLOCK));
      if (phase_index < 0) return;

      // common phase, failed flags and offsets
      for (int l = 0; l < NUM_LANES; l++) seen_phase[phase_index%RING][l] = int'(env.vif.common_phase[l]);
      for (int sc = 0; sc < env.num_sc; sc++) begin
        seen_failed[phase_index%RING][sc] = env.vif.failed[sc];
        seen_offset[phase_index%RING][sc] = int'(env.vif.offset[sc]);
        if (env.vif.failed[sc]) failed_clocks[sc]++;
      end

      // crossings of plus or minus pi
      if (phase_valid[phase_index%RING]) begin
        if (last_lane3 >= 0 && (last_lane3 < 2048) != (env.vif.common_phase[NUM_LANES-1] < 2048) &&
            last_lane3 >= 1024 && last_lane3 < 3072)
          wraps++;
        last_lane3 = int'(env.vif.common_phase[NUM_LANES-1]);
      end

      // common phase against the channel, also while it holds
      raw_valid[phase_index%RING] = word_deviation(phase_index, raw_deviation[phase_index%RING]);
      carried |= phase_valid[phase_index%RING];
      deviation[phase_index%RING] = raw_deviation[phase_index%RING];
      deviation_valid[phase_index%RING] = phase_valid[phase_index%RING] && raw_valid[phase_index%RING];

      // every subcarrier's channel phase against the common phase
      if (step_in_place) begin
        frequency[phase_index%RING] = longint'(mh_model_probe("freq", phase_index, 0, 0, 0));
        for (int sc = 0; sc < env.num_sc; sc++)
          sc_deviation_valid[phase_index%RING][sc] = channel_deviation(phase_index, sc, sc_deviation[phase_index%RING][sc]);
      end

      // The first offset change after a hold began marks a re-initialization. The model reports
      // the hold some words late, so the last four changes are kept.
      for (int sc = 0; sc < env.num_sc; sc++) begin
        if (last_offset[sc] >= 0 && int'(env.vif.offset[sc]) != last_offset[sc]) begin
          for (int k = 3; k > 0; k--) change_word[sc][k] = change_word[sc][k-1];
          change_word[sc][0] = phase_index;
          if (!(hold_first_word >= 0 && reinit_word[sc] >= hold_first_word)) reinit_word[sc] = phase_index;
        end
        last_offset[sc] = int'(env.vif.offset[sc]);
      end
      // held window
      if (phase_index == hold_first) begin
        hold_baseline_valid = window_mean(phase_index, hold_baseline);
        if (!hold_baseline_valid)
          env.error($sformatf("aligned word %0d: no common phase to hold from", phase_index));
      end else if (hold_baseline_valid && phase_index > hold_first && phase_index <= hold_last &&
                   window_mean(phase_index, mean)) begin
        step = quarter_distance(mean - hold_baseline);
        if (step < 0) step = -step;
        hold_checks++;
        if (step > hold_largest) hold_largest = step;
        if (step > PHASE_STEP_LIMIT && !hold_failed) begin
          hold_failed = 1;
          env.error($sformatf("aligned word %0d: common phase moved %0d LSB from aligned word %0d", phase_index,
                              step, hold_first), "step");
        end
      end

      // hold rule, over the words right after the release
      if (phase_index == hold_check_word) begin
        hold_check_word = -1;
        hold_checked = 1;
        check_hold(phase_index);
      end

      // one interval after the ramp has ended, against the mean before the first change
      if (phase_index == measure_word) begin
        measure_word = -1;
        measure_chain(phase_index);
      end
    endfunction

    function void take_baseline(int weight_word, int phase_index, bit [WEIGHT_W+3:0] weight[8], int reference);
      chain_first = weight_word;
      signal_chain = 0;
      baseline_valid = window_mean(phase_index, baseline);
      if (step_in_place) begin
        start_place(weight_word, phase_index, weight, reference);
        chain_based = (in_place & place_baseline_valid) != 0 || (carrier_kept && place_baseline_valid[carrier]);
      end else begin
        chain_based = baseline_valid;
      end
    endfunction

    // whether the model held the common phase of an aligned word, on anchor Psi with no contributor
    function bit phase_held(int aligned);
      for (int l = 0; l < NUM_LANES; l++) begin
        if (mh_model_probe("anchor_sc", aligned, 0, 0, l) >= 0) return 0;
        for (int sc = 0; sc < env.num_sc; sc++)
          if (mh_model_probe("keep", aligned, sc, 0, l) != 0 && mh_model_probe("weight", aligned, sc, 0, 0) != 0) return 0;
      end
      return 1;
    endfunction

    // the anchor of the first lane that has one, else the first contributor
    function int carrier_of(int aligned);
      int anchor;
      for (int l = 0; l < NUM_LANES; l++) begin
        anchor = mh_model_probe("anchor_sc", aligned, 0, 0, l);
        if (anchor >= 0) return anchor;
      end
      for (int sc = 0; sc < env.num_sc; sc++)
        if (mh_model_probe("keep", aligned, sc, 0, 0) != 0 && mh_model_probe("weight", aligned, sc, 0, 0) != 0) return sc;
      return -1;
    endfunction

    function void step_result(int phase_index, int step, string basis, bit shown = 0);
      if (step < 0) step = -step;
      phase_checks++;
      if (step > largest_step) largest_step = step;
      if (trace_events || step_in_place || signal_chain || shown)
        env.note($sformatf("aligned word %0d: common phase step %0d LSB against %s", phase_index, step, basis));
      if (step > PHASE_STEP_LIMIT)
        env.error($sformatf("aligned word %0d: common phase moved %0d LSB against %s", phase_index, step, basis), "step");
    endfunction

    // A hold that began without signal and that the hold rule could not measure must be measured
    // by the first chain to end after its release, else the step check has not run on it.
    function void measure_chain(int phase_index);
      longint checks_before = phase_checks;
      if (!step_against_channel) return;
      measure_chain_once(phase_index);
      if (open_hold >= 0 && !holding && phase_checks == checks_before) unmeasured_hold(phase_index);
      if (!holding) open_hold = -1;
    endfunction

    // whether a window that a test names spans the hold, so that every word of it is checked
    function bit named_window(int first, int release_word);
      return hold_first >= 0 && hold_first <= first && hold_last >= release_word;
    endfunction

    function void unmeasured_hold(int phase_index);
      unmeasured_holds++;
      env.error($sformatf("aligned word %0d: the hold from word %0d began without signal and neither the hold rule nor the next chain measured it",
                          phase_index, open_hold), "step");
      open_hold = -1;
    endfunction

    // A chain in which the common phase held is measured by the hold rule. The subcarrier that
    // takes it up was re-initialized against the held value over its window, so the common phase
    // after the release must equal that value against the same channel.
    function void measure_chain_once(int phase_index);
      int mean;
      chains++;
      if (step_in_place) begin
        measure_place(phase_index);
        return;
      end
      if (holding || hold_check_word >= 0) begin
        unmeasured++;
      end else if (hold_checked) begin
        hold_checked = 0;
      end else if (!baseline_valid) begin
        hold_pending = 0;
        unbased++;
      end else if (window_mean(phase_index, mean)) begin
        hold_pending = 0;
        step_result(phase_index, quarter_distance(mean - baseline), "the window before the change");
      end else begin
        unmeasured++;
      end
    endfunction

    // The subcarrier that takes the common phase up was re-initialized against the held value over
    // the window of its boundary, words R - 28 to R - 13 for the first word R after the hold, so
    // the common phase against the same channel over the 64 words from R must match it.
    function void check_hold(int last);
      int mean;
      held_events++;
      if (step_in_place ? reinit_own_valid[release_sc] && sc_window_mean(release_sc, last, PHASE_MEAN_WORDS, mean)
                        : reinit_truth_valid[release_sc] && raw_window_mean(last, PHASE_MEAN_WORDS, mean))
        step_result(last, quarter_distance(mean - (step_in_place ? reinit_own[release_sc] : reinit_truth[release_sc])),
                    $sformatf("the value held over the window that re-initialized sc %0d", release_sc), 1);
      else
        env.error($sformatf("aligned word %0d: no common phase against the channel around the hold released by sc %0d",
                            last, release_sc), "step");
    endfunction

    // A hold that ends without a re-initialized offset, as in a few words without a contributor,
    // resumes on offsets aligned before it, so it is measured like any other chain.
    function bit reinitialized();
      return release_sc >= 0 && reinit_word[release_sc] >= hold_first_word;
    endfunction

    // The hold rule stands in for the limit only for a hold that began with no enabled subcarrier
    // carrying signal, and then up to its release even where inputs return before it, because the
    // channel walks freely over such an outage. A hold that began with signal is measured against
    // the channel from the window before the change that led to it, so the chain state of that
    // moment is kept.
    function void save_chain(int first);
      saved_based = measure_word >= 0 && chain_based;
      saved_baseline = baseline;
      saved_baseline_valid = baseline_valid;
      if (!saved_based && !step_in_place) begin
        saved_baseline_valid = window_mean(first - 1, saved_baseline);
        saved_based = saved_baseline_valid;
      end
      saved_in_place = in_place;
      saved_place_baseline = place_baseline;
      saved_place_baseline_valid = place_baseline_valid;
      saved_start_weight = start_weight;
      saved_carrier = carrier;
      saved_carrier_kept = carrier_kept;
      saved_place_last = place_last;
      saved_baseline_frequency = baseline_frequency;
      saved_moved = chain_moved;
    endfunction

    function void restore_chain(int release_word);
      env.note($sformatf("aligned word %0d: sc %0d takes the common phase up after a hold from word %0d that began with signal, signal in %0d of its %0d words, measured against the channel",
                         release_word, release_sc, hold_first_word, hold_signal_words, hold_words));
      if (!saved_based) begin
        env.note($sformatf("aligned word %0d: no baseline before the hold", release_word));
        return;
      end
      if (measure_word < 0) begin
        chain_first = release_word;
        measure_word = release_word + PHASE_SETTLE_WORDS + PHASE_MEAN_WORDS;
      end
      chain_based = 1;
      signal_chain = 1;
      baseline = saved_baseline;
      baseline_valid = saved_baseline_valid;
      if (!step_in_place) return;
      in_place = saved_in_place;
      place_baseline = saved_place_baseline;
      place_baseline_valid = saved_place_baseline_valid;
      start_weight = saved_start_weight;
      carrier = saved_carrier;
      carrier_kept = saved_carrier_kept;
      place_last = saved_place_last;
      baseline_frequency = saved_baseline_frequency;
      chain_moved = saved_moved;
    endfunction

    // circular mean of the common phase against the channel over a window, held words included
    function bit raw_window_mean(int last, int count, output int mean);
      real sum_cos = 0.0;
      real sum_sin = 0.0;
      real angle;
      int found = 0;
      for (int n = last - count + 1; n <= last; n++) begin
        if (n < 0 || n <= last - RING || !raw_valid[n%RING]) continue;
        angle = TWO_PI * real'(raw_deviation[n%RING]) / real'(QUARTER_TURN);
        sum_cos += $cos(angle);
        sum_sin += $sin(angle);
        found++;
      end
      if (2 * found < count) return 0;
      mean = quarter_distance(int'($floor($atan2(sum_sin, sum_cos) / TWO_PI * real'(QUARTER_TURN) + 0.5)));
      return 1;
    endfunction

    // Circular mean of one subcarrier's deviation modulo a quarter turn over the words up to
    // `last`, at least half of them valid. The deviation of one word spreads by a few hundred LSB
    // at the lowest Es/N0, so a mean unwrapped against one of the words can fold near the
    // quarter-turn boundary.
    function bit sc_window_mean(int sc, int last, int count, output int mean);
      real sum_cos = 0.0;
      real sum_sin = 0.0;
      real angle;
      int found = 0;
      for (int n = last - count + 1; n <= last; n++) begin
        if (n < 0 || n <= last - RING || !sc_deviation_valid[n%RING][sc]) continue;
        angle = TWO_PI * real'(sc_deviation[n%RING][sc]) / real'(QUARTER_TURN);
        sum_cos += $cos(angle);
        sum_sin += $sin(angle);
        found++;
      end
      if (2 * found < count) return 0;
      mean = quarter_distance(int'($floor($atan2(sum_sin, sum_cos) / TWO_PI * real'(QUARTER_TURN) + 0.5)));
      return 1;
    endfunction

    // skews, enables, loads and modes changed by the commit on word `word`
    function void note_commit(int word, bit [7:0] moved, bit [7:0] reloaded);
      commit_moved[word] = moved;
      commit_reloaded[word] = reloaded;
    endfunction

    // Subcarriers in place keep their weight, skew and equalizer through every change of the
    // event. Their channel phase against the common phase is taken before the event from the same
    // words as the baseline.
    function void start_place(int weight_word, int phase_index, bit [WEIGHT_W+3:0] weight[8], int reference);
      in_place = '0;
      place_baseline_valid = '0;
      for (int sc = 0; sc < env.num_sc; sc++) begin
        start_weight[sc] = int'(weight[sc]);
        if (weight[sc] != 0 && env.predictor.enabled(phase_index, sc)) in_place[sc] = 1;
        place_baseline_valid[sc] = sc_window_mean(sc, phase_index, PHASE_MEAN_WORDS, place_baseline[sc]);
      end
      carrier = reference;
      carrier_kept = reference >= 0 && in_place[reference];
      chain_moved = '0;
      place_last = phase_index;
      baseline_frequency = window_frequency(phase_index);
    endfunction

    function longint window_frequency(int last);
      longint sum = 0;
      for (int n = last - PHASE_MEAN_WORDS + 1; n <= last; n++) sum += frequency[n%RING];
      return sum / PHASE_MEAN_WORDS;
    endfunction

    function void follow_place(int weight_word);
      in_place &= kept_place(weight_word);
      carrier_kept &= keeps_carrier(weight_word, carrier);
      chain_moved |= commit_moved.exists(weight_word) ? commit_moved[weight_word] : '0;
    endfunction

    function void follow_saved(int weight_word);
      saved_in_place &= kept_place(weight_word);
      saved_carrier_kept &= keeps_carrier(weight_word, saved_carrier);
      saved_moved |= commit_moved.exists(weight_word) ? commit_moved[weight_word] : '0;
    endfunction

    function bit [7:0] kept_place(int weight_word);
      bit [7:0] moved = commit_moved.exists(weight_word) ? commit_moved[weight_word] : '0;
      bit [7:0] reloaded = commit_reloaded.exists(weight_word) ? commit_reloaded[weight_word] : '0;
      bit [7:0] kept = '0;
      for (int sc = 0; sc < env.num_sc; sc++)
        kept[sc] = env.vif.weight[sc] != 0 && env.predictor.enabled(weight_word, sc) && !moved[sc] && !reloaded[sc];
      return kept;
    endfunction

    function bit keeps_carrier(int weight_word, int sc);
      bit [7:0] reloaded = commit_reloaded.exists(weight_word) ? commit_reloaded[weight_word] : '0;
      if (sc < 0 || sc >= env.num_sc) return 1;
      return !env.vif.failed[sc] && env.predictor.enabled(weight_word, sc) && !reloaded[sc];
    endfunction

    // The step is the weighted mean of the change of every subcarrier in place. Without one, the
    // continuity rules apply: the reference of a mass skew change carries the common phase through
    // its own skew change, and a common phase that held is taken up by the restored subcarrier
    // against the held value over the window that re-initialized it.
    function void measure_place(int phase_index);
      int mean;
      longint weighted = 0;
      longint total = 0;
      real change = residual_change(phase_index);
      real pivot = pivot_skew(phase_index);

      if (holding || hold_check_word >= 0) begin
        unmeasured++;
        env.note($sformatf("aligned word %0d: not measured, the common phase still holds", phase_index));
        return;
      end
      if (hold_checked) begin
        hold_checked = 0;
        return;
      end
      hold_pending = 0;
      if (!chain_based) begin
        unbased++;
        env.note($sformatf("aligned word %0d: no baseline before the change", phase_index));
        return;
      end
      for (int sc = 0; sc < env.num_sc; sc++) begin
        if (!in_place[sc] || !place_baseline_valid[sc] || !sc_window_mean(sc, phase_index, PHASE_MEAN_WORDS, mean)) continue;
        weighted += longint'(start_weight[sc]) *
                    quarter_distance(mean - place_baseline[sc] - frequency_drift(change, sc, pivot));
        total += longint'(start_weight[sc]);
      end
      if (total != 0)
        step_result(phase_index, int'(weighted / total), $sformatf("subcarriers in place 0x%02x", in_place));
      else if (carrier_kept && place_baseline_valid[carrier] && sc_window_mean(carrier, phase_index, PHASE_MEAN_WORDS, mean))
        step_result(phase_index, quarter_distance(mean - place_baseline[carrier] - frequency_drift(change, carrier, pivot)),
                    $sformatf("reference %0d, which keeps its offset", carrier));
      else if (signal_chain && unmoved_change(phase_index, change, pivot, mean))
        step_result(phase_index, mean, "the subcarriers that kept their skew through a hold with signal");
      else begin
        unmeasured++;
        env.note($sformatf("aligned word %0d: no subcarrier in place and no continuity rule to measure against", phase_index));
      end
    endfunction

    // Equal-weight mean of the change of every enabled subcarrier whose skew and enable stayed
    // through the chain, whatever its weight or equalizer, because the channel phase of such a
    // subcarrier runs on across a hold while the common phase stays.
    function bit unmoved_change(int phase_index, real change, real pivot, output int step);
      int mean;
      int sum = 0;
      int count = 0;
      for (int sc = 0; sc < env.num_sc; sc++) begin
        if (chain_moved[sc] || !place_baseline_valid[sc] || !env.predictor.enabled(phase_index, sc) ||
            !sc_window_mean(sc, phase_index, PHASE_MEAN_WORDS, mean)) continue;
        sum += quarter_distance(mean - place_baseline[sc] - frequency_drift(change, sc, pivot));
        count++;
      end
      if (count == 0) return 0;
      step = sum / count;
      return 1;
    endfunction

    // Change of the channel frequency less the NCO frequency word between the window before the
    // event and the window ending at `last`, in 2^-24 turn per symbol.
    function real residual_change(int last);
      real words = real'(last - place_last);
      real channel = channel_drift_hz * 4.0 * words / CHANNEL_SYMBOL_RATE * 16777216.0;
      return channel - real'(window_frequency(last) - baseline_frequency);
    endfunction

    // skew of the weighted mean over the window ending at `last`, with the weights in use
    function real pivot_skew(int last);
      real sum = 0.0;
      real total = 0.0;
      for (int n = last - PHASE_MEAN_WORDS + 1; n <= last; n++)
        for (int sc = 0; sc < env.num_sc; sc++) begin
          sum += real'(seen_weight[n%RING][sc]) * real'(env.active_skew[sc]);
          total += real'(seen_weight[n%RING][sc]);
        end
      return total > 0.0 ? sum / total : real'(env.active_skew[int'(env.vif.reference_sc)]);
    endfunction

    // Within an event the offsets stay where they are, so the common phase follows the weighted
    // mean of the subcarriers that carry it. A change of the residual frequency then turns the
    // deviation of subcarrier k by the change times its skew less that mean.
    function int frequency_drift(real change, int sc, real pivot);
      return int'(change * (real'(env.active_skew[sc]) - pivot) / 4096.0);
    endfunction

    // Phase that the model sends to mh_slice for one subcarrier against that subcarrier's own
    // channel phase, less the NCO phase, averaged over the lanes modulo a quarter turn.
    function bit own_error(int aligned, int sc, output int value);
      int symbol;
      int count = 0;
      int sum = 0;
      int anchor = 0;
      int difference;
      for (int l = 0; l < NUM_LANES; l++) begin
        symbol = env.predictor.source_symbol(aligned, sc, l);
        if (symbol < 0 || !env.predictor.input_valid[sc][(symbol/4)%RING]) continue;
        difference = mh_model_probe("phase", aligned, sc, 0, l) -
                     phase_word(mh_chan_true_phase_at(sc, symbol + 4 * env.source.chan_base[sc])) +
                     int'(nco_phase[(symbol/4)%RING][symbol%4]);
        if (count == 0) anchor = difference;
        sum += quarter_distance(difference - anchor);
        count++;
      end
      if (count == 0) return 0;
      value = quarter_distance(anchor + sum / count);
      return 1;
    endfunction

    // one line per aligned word with the state of every subcarrier, for +TRACE_FIRST and +TRACE_LAST
    function void trace(int m);
      string line;
      string states = "TRF";
      int value;
      int mean;
      line = $sformatf("trace %0d ref %0d anchor %0d", m, mh_model_probe("reference", m, 0, 0, 0),
                       mh_model_probe("anchor_sc", m, 0, 0, 0));
      line = {line, $sformatf(" lock %0d freq %0d", mh_model_probe("locked", m, 0, 0, 0), mh_model_probe("freq", m, 0, 0, 0))};
      value = env.predictor.source_symbol(m, env.truth_sc, 0);
      if (value >= 0)
        line = {line, $sformatf(" chan %0d", (phase_word(mh_chan_true_phase_at(env.truth_sc, value + 4 * env.source.chan_base[env.truth_sc])) -
                                              int'(nco_phase[(value/4)%RING][value%4]) + 4096) % 4096)};
      line = {line, deviation_valid[m%RING] ? $sformatf(" cmp %0d", deviation[m%RING]) : " cmp -"};
      line = {line, window_mean(m, mean) ? $sformatf(" mean %0d", mean) : " mean -"};
      for (int sc = 0; sc < env.num_sc; sc++) begin
        line = {line, $sformatf(" | %0d en %0d w %0d %s s %0d live %0d skew %0d off %0d err ", sc,
                                mh_model_probe("enable", m, sc, 0, 0), mh_model_probe("weight", m, sc, 0, 0),
                                states.substr(mh_model_probe("state", m, sc, 0, 0), mh_model_probe("state", m, sc, 0, 0)),
                                mh_model_probe("settle", m, sc, 0, 0), mh_model_probe("live", m, sc, 0, 0),
                                mh_model_probe("skew", m, sc, 0, 0), mh_model_probe("offset", m, sc, 0, 0))};
        line = {line, own_error(m, sc, value) ? $sformatf("%0d", value) : "-"};
      end
      $display("%s", line);
    endfunction

    // recorded probes of word m against the model
    function void compare_model(int m);
      int expected;
      int slot = m % RING;
      if (m < 0) return;
      if (m >= trace_first && m <= trace_last) trace(m);
      expected = mh_model_probe("reference", m, 0, 0, 0);
      if (seen_reference[slot] != expected)
        env.error($sformatf("aligned word %0d: reference %0d, model %0d", m, seen_reference[slot], expected));
      if (int'(phase_valid[slot]) != mh_model_probe("common_valid", m, 0, 0, 0))
        env.error($sformatf("aligned word %0d: weights in use %s, model disagrees", m,
                            phase_valid[slot] ? "set" : "all zero"));
      for (int l = 0; l < NUM_LANES; l++) begin
        expected = mh_model_probe("common_phase", m, 0, 0, l);
        if (seen_phase[slot][l] != expected)
          env.error($sformatf("aligned word %0d lane %0d: common phase %0d, model %0d", m, l, seen_phase[slot][l], expected));
      end
      for (int sc = 0; sc < env.num_sc; sc++) begin
        expected = mh_model_probe("weight", m, sc, 0, 0);
        if (int'(seen_weight[slot][sc] >> WEIGHT_RAMP_BITS) != expected)
          env.error($sformatf("aligned word %0d sc %0d: weight %0d, model %0d", m, sc,
                              seen_weight[slot][sc] >> WEIGHT_RAMP_BITS, expected));
        expected = mh_model_probe("failed", m, sc, 0, 0);
        if (int'(seen_failed[slot][sc]) != expected)
          env.error($sformatf("aligned word %0d sc %0d: failed %0b, model %0d", m, sc, seen_failed[slot][sc], expected));
        expected = mh_model_probe("offset", m, sc, 0, 0);
        if (seen_offset[slot][sc] != expected)
          env.error($sformatf("aligned word %0d sc %0d: offset %0d, model %0d", m, sc, seen_offset[slot][sc], expected));
        for (int pol = 0; pol < NUM_POL; pol++) begin
          expected = mh_model_probe("kc", m, sc, pol, 0);
          if (seen_correction[slot][sc][pol] != expected)
            env.error($sformatf("output word %0d sc %0d pol %0d: quadrant correction %0d, model %0d", m, sc, pol,
                                seen_correction[slot][sc][pol], expected));
          expected = mh_model_probe("sync", m, sc, pol, 0);
          if (int'(seen_sync[slot][sc][pol]) != expected)
            env.error($sformatf("output word %0d sc %0d pol %0d: pilot sync %0b, model %0d", m, sc, pol,
                                seen_sync[slot][sc][pol], expected));
        end
      end
    endfunction
  endclass

  class mh_env;
    virtual mh_tb_if vif;
    int num_sc;
    string test_name;
    mh_rng rng;
    mh_regs regs;
    mh_source source;
    mh_model_stepper model;
    mh_lane_predictor predictor;
    mh_word drive_word;
    mh_outputs seen;
    mh_symbol_checker symbols;
    mh_invariants invariants;

    // controls applied from the next clock
    bit rst_n_ctl;
    bit presetn_ctl;

    // clock bookkeeping
    longint cycle;
    longint max_cycles;
    int word;
    int reset_run;

    // register port
    mh_apb_item apb_queue[$];
    mh_apb_item apb_current;
    apb_phase_e apb_phase;

    // commit requests and active configuration
    bit pending;
    bit [7:0] commit_load;
    int last_commit_word;
    bit [7:0] last_commit_load;
    int commits_taken;
    int active_skew[8];
    int active_mode[8];
    bit [7:0] active_enable;
    bit [31:0] active_coef[8][NUM_COEF];
    bit channel_follows_skew;
    int truth_sc;

    // status seen through reads
    int first_lock_word;
    bit unlock_seen;
    bit last_lock_read;

    // results
    int errors;
    int kind_errors[string];
    int errors_shown;
    int errors_dropped;
    bit stop_on_error;
    bit reported;
    bit ports_only;
    longint compared;
    longint reads_checked;
    longint valid_lanes_seen;
    longint invalid_lanes_seen;

    function new(virtual mh_tb_if vif, int num_sc);
      this.vif = vif;
      this.num_sc = num_sc;
      max_cycles = 400_000;
      errors_shown = 20;
      void'($value$plusargs("ERRORS=%d", errors_shown));
      stop_on_error = $test$plusargs("STOP_ON_ERROR");
      word = -1;
      apb_phase = APB_IDLE;
      first_lock_word = -1;
      drive_word = new();
      seen = new();
      regs = new(num_sc);
      predictor = new(num_sc);
      symbols = new(this);
      invariants = new(this);
    endfunction

    function void start(string test_name, int seed);
      this.test_name = test_name;
      rng = new(seed);
      source = new(num_sc, rng);
      source.new_channel(seed);
      model = new(num_sc);
      vif.rst_n = 0;
      vif.presetn = 0;
      vif.psel = 0;
      vif.penable = 0;
      vif.checks_on = 0;
    endfunction

    // An error without a kind counts as other, which KNOWN_FAILING never waives.
    function void error(string message, string kind = "other");
      if (invariants != null && invariants.only_step_errors && kind != "step") begin
        errors_dropped++;
        return;
      end
      errors++;
      kind_errors[kind]++;
      if (errors <= errors_shown) $display("ERROR clock %0d word %0d: %s", cycle, word, message);
      else if (errors == errors_shown + 1) $display("further errors not shown");
      if (stop_on_error) report();
    endfunction

    function void note(string message);
      $display("%s: %s", test_name, message);
    endfunction

    task clock();
      @(negedge vif.clk);
      drive();
      #0.5;
      sample();
    endtask

    function void drive();
      cycle++;
      if (cycle > max_cycles) begin
        error($sformatf("watchdog: no end after %0d clocks", max_cycles));
        report();
      end
      vif.rst_n = rst_n_ctl;
      vif.presetn = presetn_ctl;
      word = rst_n_ctl ? word + 1 : -1;
      if (channel_follows_skew && rst_n_ctl && (word == 0 || (pending && word % SUPERFRAME_CLOCKS == 0)))
        match_channel_skew();
      source.next(rst_n_ctl, drive_word);
      for (int sc = 0; sc < NUM_SC_MAX; sc++) begin
        vif.in_valid[sc] = drive_word.valid[sc][0];
        vif.in_pilot[sc] = drive_word.pilot[sc][NUM_LANES-1:0];
        for (int pol = 0; pol < NUM_POL; pol++) begin
          for (int s = 0; s < SAMPLES_PER_WORD; s++) begin
            vif.in_i[sc][pol][s] = drive_word.in_i[sc*16+pol*8+s][SAMPLE_W-1:0];
            vif.in_q[sc][pol][s] = drive_word.in_q[sc*16+pol*8+s][SAMPLE_W-1:0];
          end
        end
      end
      apb_drive();
    endfunction

    // The channel delays the transmit-laser phase of subcarrier k by 63 - d_k symbols, so that
    // the committed skew d_k brings every subcarrier to the same laser phase. The channel skew
    // changes with the input word that carries the commit marker, as the delay line does.
    function void match_channel_skew();
      for (int sc = 0; sc < num_sc; sc++)
        mh_chan_set_sc(sc, "skew_symbols", real'(63 - int'(regs.get(sc_addr(sc, SC_CFG)) & 32'h3F)));
    endfunction

    function void apb_drive();
      case (apb_phase)
        APB_SETUP: begin
          apb_phase = APB_ACCESS;
          vif.penable = 1;
        end
        APB_ACCESS: ;
        default: begin
          if (apb_queue.size() > 0) begin
            apb_current = apb_queue.pop_front();
            apb_phase = APB_SETUP;
            vif.psel = 1;
            vif.penable = 0;
            vif.paddr = apb_current.addr[APB_ADDR_W-1:0];
            vif.pwrite = apb_current.write;
            vif.pwdata = apb_current.write ? apb_current.data : rng.next();
            vif.pstrb = apb_current.write ? apb_current.strb : 4'h0;
            vif.pprot = 3'(rng.next());
          end else begin
            vif.psel = 0;
            vif.penable = 0;
            vif.pwrite = rng.next() % 2 == 1;
            vif.paddr = 12'(rng.next());
          end
        end
      endcase
    endfunction

    function bit commit_hold();
      return word >= 0 && (word % SUPERFRAME_CLOCKS) < 2;
    endfunction

    function void capture();
      for (int sc = 0; sc < NUM_SC_MAX; sc++) begin
        seen.valid[sc] = int'(vif.out_valid[sc]);
        seen.pilot[sc] = int'(vif.out_pilot[sc]);
        for (int pol = 0; pol < NUM_POL; pol++) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            seen.out_i[sc*8+pol*4+lane] = sext(32'(vif.out_i[sc][pol][lane]), SOFT_W);
            seen.out_q[sc*8+pol*4+lane] = sext(32'(vif.out_q[sc][pol][lane]), SOFT_W);
            seen.hard[sc*8+pol*4+lane] = int'(vif.out_hard[sc][pol][lane]);
          end
        end
      end
    endfunction

    function void sample();
      bit completing_read;
      capture();

      // register port
      completing_read = apb_phase == APB_ACCESS && vif.pready && !apb_current.write;
      if (vif.checks_on && !completing_read && vif.prdata != 0)
        error($sformatf("prdata 0x%08x outside a completing read", vif.prdata));
      if (apb_phase == APB_ACCESS) apb_access();

      // commit, model step and scoreboard
      if (rst_n_ctl) begin
        reset_run = 0;
        if (word % SUPERFRAME_CLOCKS == 0) take_commit();
        model.step(word, drive_word);
        predictor.record(word, drive_word);
        if (word == 0) invariants.restart();
        if (vif.checks_on && !ports_only) invariants.check(word);
      end else begin
        reset_run++;
      end
      compare();

      if (!presetn_ctl) begin
        regs.reset();
        mh_model_shadow_reset();
        pending = 0;
        commit_load = '0;
      end
    endfunction

    function void apb_access();
      bit expect_ready = presetn_ctl && !(apb_current.write && commit_hold());
      if (vif.pready !== expect_ready)
        error($sformatf("pready %0b, expected %0b (%s 0x%03x, presetn %0b, word %0d)", vif.pready,
                        expect_ready, apb_current.write ? "write" : "read", apb_current.addr,
                        presetn_ctl, word));
      if (vif.pready === 1'b1) begin
        apb_complete();
      end else if (++apb_current.wait_states > APB_TIMEOUT) begin
        error($sformatf("apb transfer to 0x%03x never completes", apb_current.addr));
        apb_current.done = 1;
        apb_current.slverr = 1;
        apb_phase = APB_IDLE;
      end
    endfunction

    function void apb_complete();
      mh_apb_item item = apb_current;
      bit expect_error = regs.is_error(item.addr, item.write);
      bit [31:0] expected;
      bit [31:0] check_mask;
      item.done = 1;
      item.rdata = vif.prdata;
      item.slverr = vif.pslverr;
      item.done_word = word;
      item.done_cycle = cycle;
      apb_phase = APB_IDLE;
      if (item.slverr != expect_error)
        error($sformatf("pslverr %0b, expected %0b (%s 0x%03x)", item.slverr, expect_error,
                        item.write ? "write" : "read", item.addr));
      if (item.write) begin
        if (!item.slverr) apply_write(item);
      end else if (item.slverr) begin
        if (item.rdata != 0) error($sformatf("failed read of 0x%03x returns 0x%08x", item.addr, item.rdata));
      end else begin
        expect_read(item.addr, expected, check_mask);
        if (check_mask != 0) reads_checked++;
        if ((item.rdata & check_mask) != (expected & check_mask))
          error($sformatf("read 0x%03x: expected 0x%08x (mask 0x%08x), seen 0x%08x", item.addr,
                          expected, check_mask, item.rdata));
        if (item.addr == ADDR_STATUS) lock_read(item.rdata[0]);
      end
    endfunction

    // LOAD is a plain field while no request is pending, and any LOAD write while one is pending
    // ORs its mask in. The commit that takes the request clears REQ and LOAD.
    function void apply_write(mh_apb_item item);
      bit request;
      regs.write(item.addr, item.data, item.strb);
      mh_model_shadow_write(item.addr, int'(item.data), int'(item.strb));
      if (item.addr != ADDR_COMMIT) return;
      request = item.strb[0] && item.data[0];
      if (item.strb[1] && !pending) commit_load = item.data[15:8] & 8'((1 << num_sc) - 1);
      else if (item.strb[1]) commit_load |= item.data[15:8] & 8'((1 << num_sc) - 1);
      if (request) pending = 1;
    endfunction

    function void lock_read(bit locked);
      if (locked && first_lock_word < 0) first_lock_word = word - STATUS_DELAY;
      if (!locked && last_lock_read) unlock_seen = 1;
      last_lock_read = locked;
    endfunction

    function void clear_lock_tracking();
      first_lock_word = -1;
      unlock_seen = 0;
      last_lock_read = 0;
    endfunction

    // expected read data and the bits that are checked
    function void expect_read(int addr, output bit [31:0] value, output bit [31:0] check_mask);
      int locked;
      int freq;
      int relative;
      int sc;
      int modelled;
      bit in_reset = !rst_n_ctl;
      bit commit_clock = word >= 0 && word % SUPERFRAME_CLOCKS == 0;
      value = '0;
      check_mask = '1;
      model.status(word, locked, freq);
      case (regs.kind(addr))
        REG_RW: value = regs.get(addr);
        REG_COMMIT: begin
          value = {16'h0, commit_load, 7'h0, pending};
          if (commit_clock) check_mask = ~32'h1;
        end
        REG_RO: begin
          if (addr == ADDR_ID) begin
            value = {16'h4D48, 8'(num_sc), 8'h01};
          end else if (addr == ADDR_STATUS) begin
            if (in_reset || commit_clock) check_mask &= ~COMMIT_PENDING_BIT;
            if (!in_reset) begin
              value = {30'h0, pending, locked[0]};
              modelled = mh_model_read(addr, word);
              if (modelled < 0) check_mask &= ~(PHASE_VALID_BIT | REFERENCE_FIELD);
              else value |= 32'(modelled) & (PHASE_VALID_BIT | REFERENCE_FIELD);
            end
          end else if (addr == ADDR_FO_FREQ) begin
            if (!in_reset) value = {8'h0, freq[23:0]};
          end else if (addr < ADDR_TAP_BASE) begin
            relative = (addr - ADDR_SC_BASE) % SC_STRIDE;
            modelled = in_reset ? -1 : mh_model_read(addr, word);
            if (modelled >= 0) value = modelled;
            else if (!in_reset && !(relative inside {SC_SLIPS, SC_RESEEDS, SC_OFFSET})) check_mask = '0;
          end else begin
            relative = addr - ADDR_ADAPTED_BASE;
            sc = relative / 'h80;
            relative = relative % 'h80;
            modelled = in_reset ? -1 : mh_model_read(addr, word);
            if (in_reset) value = identity_tap(relative / 'h20, (relative % 'h20) / 4);
            else if (modelled >= 0) value = modelled;
            else value = active_coef[sc][(relative/'h20)*NUM_TAPS+(relative%'h20)/4];
            if (modelled < 0 && !in_reset && last_commit_load[sc] && word - last_commit_word < 8) check_mask = '0;
          end
        end
        default: ;
      endcase
    endfunction

    // commit clock: reset end or a pending request
    function bit [7:0] moved_mask(int previous_skew[8], bit [7:0] previous_enable);
      bit [7:0] moved = previous_enable ^ active_enable;
      for (int sc = 0; sc < num_sc; sc++) moved[sc] |= previous_skew[sc] != active_skew[sc];
      return moved;
    endfunction

    function bit [7:0] reloaded_mask(bit [7:0] load, int previous_mode[8]);
      bit [7:0] reloaded = load;
      for (int sc = 0; sc < num_sc; sc++) reloaded[sc] |= previous_mode[sc] != active_mode[sc];
      return reloaded;
    endfunction

    function void take_commit();
      bit [7:0] load;
      int previous_skew[8];
      bit [7:0] previous_enable;
      int previous_mode[8];
      if (word == 0) begin
        model.restart();
        load = '1;
      end else if (pending) begin
        mh_model_commit(word, int'(commit_load));
        load = commit_load;
      end else begin
        return;
      end
      pending = 0;
      commit_load = '0;
      last_commit_word = word;
      last_commit_load = load;
      commits_taken++;
      previous_skew = active_skew;
      previous_enable = active_enable;
      previous_mode = active_mode;
      active_enable = 8'(regs.get(ADDR_SC_ENABLE));
      for (int sc = 0; sc < NUM_SC_MAX; sc++) begin
        active_skew[sc] = sc < num_sc ? int'(regs.get(sc_addr(sc, SC_CFG)) & 32'h3F) : 0;
        active_mode[sc] = sc < num_sc ? int'(regs.get(sc_addr(sc, SC_CFG)) >> 16) & 3 : 0;
        if (sc < num_sc && load[sc])
          for (int c = 0; c < NUM_COEF; c++) active_coef[sc][c] = regs.tap(sc, c / NUM_TAPS, c % NUM_TAPS);
      end
      if (word != 0) invariants.note_commit(word, moved_mask(previous_skew, previous_enable), reloaded_mask(load, previous_mode));
      if (word == 0) predictor.restart(active_skew, active_enable);
      else predictor.commit(word, active_skew, active_enable);
    endfunction

    function void compare();
      mh_outputs expected;
      bit predicted_valid;
      bit predicted_pilot;
      int out_word;
      int index;
      if (!rst_n_ctl) begin
        if (reset_run >= 2)
          for (int sc = 0; sc < num_sc; sc++)
            if (seen.valid[sc] != 0) error($sformatf("out_valid[%0d] = 0x%0h during rst_n", sc, seen.valid[sc]));
        return;
      end
      out_word = word - LAT_TOTAL;
      for (int sc = 0; sc < num_sc; sc++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          predictor.predict(out_word, sc, lane, predicted_valid, predicted_pilot);
          if (seen.valid[sc][lane] != predicted_valid)
            error($sformatf("sc %0d lane %0d: out_valid %0b, expected %0b from the input stream", sc,
                            lane, seen.valid[sc][lane], predicted_valid));
          else if (predicted_valid && seen.pilot[sc][lane] != predicted_pilot)
            error($sformatf("sc %0d lane %0d: out_pilot %0b, expected %0b from the input stream", sc,
                            lane, seen.pilot[sc][lane], predicted_pilot));
          if (seen.valid[sc][lane]) valid_lanes_seen++;
          else invalid_lanes_seen++;
        end
      end
      if (out_word < 0) return;
      if (!model.ready(out_word)) begin
        error($sformatf("model output of word %0d is not available", out_word));
        return;
      end

      expected = model.output_word(out_word);
      for (int sc = 0; sc < num_sc; sc++) begin
        if (seen.valid[sc] != expected.valid[sc]) begin
          error($sformatf("sc %0d: out_valid expected 0x%0h seen 0x%0h", sc, expected.valid[sc],
                          seen.valid[sc]));
          continue;
        end
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (!expected.valid[sc][lane]) continue;
          if (seen.pilot[sc][lane] != expected.pilot[sc][lane])
            error($sformatf("sc %0d lane %0d: out_pilot expected %0b seen %0b", sc, lane,
                            expected.pilot[sc][lane], seen.pilot[sc][lane]));
          for (int pol = 0; pol < NUM_POL; pol++) begin
            index = sc * 8 + pol * 4 + lane;
            compared++;
            if (seen.out_i[index] != expected.out_i[index] || seen.out_q[index] != expected.out_q[index] ||
                seen.hard[index] != expected.hard[index])
              error($sformatf("sc %0d pol %0d lane %0d: expected i %0d q %0d hard %0h, seen i %0d q %0d hard %0h",
                              sc, pol, lane, expected.out_i[index], expected.out_q[index],
                              expected.hard[index], seen.out_i[index], seen.out_q[index],
                              seen.hard[index]));
          end
        end
      end
      symbols.judge(out_word, seen);
    endfunction

    function void assertion_failed(string name);
      error({"assertion ", name});
    endfunction

    function void report();
      string kinds;
      if (reported) return;
      reported = 1;
      $display("%s: %0d symbols compared, %0d valid and %0d invalid lanes, %0d commits, %0d clocks",
               test_name, compared, valid_lanes_seen, invalid_lanes_seen, commits_taken, cycle);
      $display("%s: %0d weight checks, %0d drops, restores or handovers, %0d measured, %0d held, largest common phase step %0d LSB",
               test_name, invariants.weight_checks, invariants.events, invariants.phase_checks, invariants.held_events,
               invariants.largest_step);
      $display("%s: %0d chains without a baseline, %0d without a rule to measure against, %0d closed at %0d words",
               test_name, invariants.unbased, invariants.unmeasured, invariants.closed_chains, CHAIN_WORDS);
      if (invariants.step_against_channel && invariants.open_hold >= 0) invariants.unmeasured_hold(word);
      $display("%s: %0d holds begun without signal measured by the hold rule, %0d holds begun with signal measured against the channel, %0d holds begun without signal not measured",
               test_name, invariants.held_events, invariants.signal_holds, invariants.unmeasured_holds);
      if (errors_dropped != 0)
        $display("%s: %0d errors of other checks not counted under +ONLY_STEP_ERRORS", test_name, errors_dropped);
      if (symbols.active)
        for (int sc = 0; sc < num_sc; sc++)
          $display("%s: sc %0d symbol error rate %0.2e, %0d of %0d polarization words in another quadrant in %0d runs",
                   test_name, sc, symbols.error_rate(sc), symbols.wrong[sc], symbols.judged[sc], symbols.runs[sc]);
      if (invariants.weight_checks == 0 && !ports_only) error("the invariant checks never ran");
      if (errors == 0) begin
        $display("%s PASSED", test_name);
      end else begin
        kinds = "";
        foreach (kind_errors[kind]) kinds = {kinds, kinds == "" ? "" : ", ", $sformatf("%s %0d", kind, kind_errors[kind])};
        $display("%s FAILED with %0d errors by kind: %s", test_name, errors, kinds);
      end
      $finish;
    endfunction
  endclass

endpackage
