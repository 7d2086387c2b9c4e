module mh_csr
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    // the protection attributes grant nothing in this block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

           mh_cfg_if.source cfg_if,
           mh_status_if.csr status_if,
    output logic            marker
);

  localparam int WORD_W = APB_DATA_W;
  localparam int STRB_W = WORD_W / 8;
  localparam int WORD_ADDR_W = APB_ADDR_W - 2;
  localparam int FRAME_COUNT_W = $clog2(SUPERFRAME_CLOCKS);
  localparam int GLOBAL_WORDS = 17;
  localparam int SC_WORDS = 7;
  localparam int HALF_W = WORD_W / 2;
  localparam int LOAD_LSB = 8;
  localparam int RESEED_CLEAR_LSB = 8;

  // identification
  localparam logic [15:0] ID_TAG = 16'h4D48;
  localparam logic [7:0] REVISION = 8'h01;

  // global word indices
  localparam int ID_WORD = 0;
  localparam int COMMIT_WORD = 1;
  localparam int STATUS_WORD = 2;
  localparam int SC_ENABLE_WORD = 3;
  localparam int REF_CFG_WORD = 4;
  localparam int FO_GAIN_WORD = 5;
  localparam int FO_LOCK_CFG_WORD = 6;
  localparam int FO_FREQ_WORD = 7;
  localparam int WAVG_CFG_WORD = 8;
  localparam int OUTLIER_QUAL_WORD = 9;
  localparam int FAIL_CFG_WORD = 10;
  localparam int PILOT_CFG_WORD = 11;
  localparam int ADAPT_STEP_WORD = 12;
  localparam int CMA_RADIUS_WORD = 13;
  localparam int CMA_SWITCH_WORD = 14;
  localparam int DEGEN_CFG_WORD = 15;
  localparam int COUNT_CLEAR_WORD = 16;

  // subcarrier word slots
  localparam int SC_CFG_SLOT = 0;
  localparam int SC_STATE_SLOT = 1;
  localparam int SC_SNR_SLOT = 2;
  localparam int SC_WEIGHT_SLOT = 3;
  localparam int SC_SLIPS_SLOT = 4;
  localparam int SC_RESEEDS_SLOT = 5;
  localparam int SC_OFFSET_SLOT = 6;

  // address regions, paddr[11:10]
  localparam logic [1:0] REGION_MAIN = 2'd0;
  localparam logic [1:0] REGION_PROGRAMMED = 2'd1;
  localparam logic [1:0] REGION_ADAPTED = 2'd2;

  // blocks of the main region, paddr[9:8]
  localparam logic [1:0] BLOCK_GLOBAL = 2'd0;
  localparam logic [1:0] BLOCK_SUBCARRIER = 2'd1;

  localparam logic [WORD_W-1:0] SC_CFG_MASK = 32'h0003_FF3F;
  localparam logic [WORD_W-1:0] SC_CFG_RESET = 32'h0000_2000;

  typedef logic [GLOBAL_WORDS-1:0][WORD_W-1:0] global_words_t;
  typedef logic [NUM_SC-1:0][WORD_W-1:0] sc_words_t;
  typedef sc_cfg_t [NUM_SC-1:0] sc_cfg_array_t;
  typedef coef_set_t [NUM_SC-1:0] coef_bank_t;

  typedef struct packed {
    logic fo_locked;
    logic [FREQ_W-1:0] fo_freq;
    logic phase_valid;
    logic [2:0] reference_sc;
    logic [NUM_SC-1:0][MODE_W-1:0] mode;
    logic [NUM_SC-1:0] acquiring;
    logic [NUM_SC-1:0] tracking;
    logic [NUM_SC-1:0] failed;
    logic [NUM_SC-1:0][NUM_POL-1:0] pilot_sync;
    logic [NUM_SC-1:0][SNR_W-1:0] snr;
    logic [NUM_SC-1:0][WEIGHT_W-1:0] weight;
    logic [NUM_SC-1:0][PHASE_W-1:0] offset;
  } status_t;

  function automatic logic [WORD_W-1:0] global_mask(input int index);
    case (index)
      SC_ENABLE_WORD: return WORD_W'((64'd1 << NUM_SC) - 64'd1);
      REF_CFG_WORD: return 32'h0000_0007;
      FO_GAIN_WORD: return 32'h0000_FFFF;
      FO_LOCK_CFG_WORD: return 32'hFFFF_FFFF;
      WAVG_CFG_WORD: return 32'h000F_1FFF;
      OUTLIER_QUAL_WORD: return 32'h0001_FFFF;
      FAIL_CFG_WORD: return 32'h00FF_FFFF;
      PILOT_CFG_WORD: return 32'h0000_00FF;
      ADAPT_STEP_WORD: return 32'h0000_0FFF;
      CMA_RADIUS_WORD: return 32'h0000_FFFF;
      CMA_SWITCH_WORD: return 32'h00FF_FFFF;
      DEGEN_CFG_WORD: return 32'h0000_0FFF;
      default: return '0;
    endcase
  endfunction

  function automatic logic [WORD_W-1:0] global_reset(input int index);
    case (index)
      SC_ENABLE_WORD: return WORD_W'((64'd1 << NUM_SC) - 64'd1);
      FO_GAIN_WORD: return 32'h0000_FDF7;
      FO_LOCK_CFG_WORD: return 32'h0100_0800;
      WAVG_CFG_WORD: return 32'h0002_0840;
      OUTLIER_QUAL_WORD: return 32'h0001_FFFF;
      FAIL_CFG_WORD: return 32'h0033_2F00;
      PILOT_CFG_WORD: return 32'h0000_0043;
      ADAPT_STEP_WORD: return 32'h0000_0E87;
      CMA_RADIUS_WORD: return 32'h0000_034D;
      CMA_SWITCH_WORD: return 32'h0008_01A0;
      DEGEN_CFG_WORD: return 32'h0000_0400;
      default: return '0;
    endcase
  endfunction

  function automatic global_words_t global_defaults();
    global_words_t words;
    for (int index = 0; index < GLOBAL_WORDS; index++) words[index] = global_reset(index);
    return words;
  endfunction

  function automatic coef_bank_t coef_defaults();
    coef_bank_t bank;
    bank = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      bank[sc][ROW_XX][CENTER_TAP].re = COEF_W'(COEF_ONE);
      bank[sc][ROW_YY][CENTER_TAP].re = COEF_W'(COEF_ONE);
    end
    return bank;
  endfunction

  function automatic logic [WORD_W-1:0] coef_word(input coef_t value);
    return {(HALF_W - COEF_W)'(0), value.im, (HALF_W - COEF_W)'(0), value.re};
  endfunction

  function automatic logic [WORD_W-1:0] merge(input logic [WORD_W-1:0] old_word,
                                              input logic [WORD_W-1:0] new_word,
                                              input logic [WORD_W-1:0] enable);
    return (old_word & ~enable) | (new_word & enable);
  endfunction

  function automatic sc_cfg_array_t decode_sc(input global_words_t words,
                                              input sc_words_t sc_words);
    sc_cfg_array_t cfg;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      cfg[sc].enable = words[SC_ENABLE_WORD][sc];
      cfg[sc].skew = sc_words[sc][SKEW_W-1:0];
      cfg[sc].soft_scale = sc_words[sc][8+:SCALE_W];
      cfg[sc].adapt_mode = sc_words[sc][16+:MODE_W];
    end
    return cfg;
  endfunction

  function automatic fo_cfg_t decode_fo(input global_words_t words);
    fo_cfg_t cfg;
    cfg.acq_kp = words[FO_GAIN_WORD][0+:GAIN_W];
    cfg.acq_ki = words[FO_GAIN_WORD][4+:GAIN_W];
    cfg.trk_kp = words[FO_GAIN_WORD][8+:GAIN_W];
    cfg.trk_ki = words[FO_GAIN_WORD][12+:GAIN_W];
    cfg.lock_band = words[FO_LOCK_CFG_WORD][0+:LOCK_BAND_W];
    cfg.lock_count = words[FO_LOCK_CFG_WORD][16+:LOCK_COUNT_W];
    return cfg;
  endfunction

  function automatic cpr_cfg_t decode_cpr(input global_words_t words);
    cpr_cfg_t cfg;
    cfg.pref_ref = words[REF_CFG_WORD][2:0];
    cfg.outlier_phase = words[WAVG_CFG_WORD][7:0];
    cfg.min_valid = words[WAVG_CFG_WORD][12:8];
    cfg.track_shift = words[WAVG_CFG_WORD][19:16];
    cfg.outlier_quality = words[OUTLIER_QUAL_WORD][QUAL_W-1:0];
    cfg.var_threshold = words[FAIL_CFG_WORD][15:0];
    cfg.fail_count = words[FAIL_CFG_WORD][19:16];
    cfg.restore_count = words[FAIL_CFG_WORD][23:20];
    cfg.sync_count = words[PILOT_CFG_WORD][3:0];
    cfg.loss_count = words[PILOT_CFG_WORD][7:4];
    return cfg;
  endfunction

  function automatic adapt_cfg_t decode_adapt(input global_words_t words);
    adapt_cfg_t cfg;
    cfg.mu_cma = words[ADAPT_STEP_WORD][3:0];
    cfg.mu_dd = words[ADAPT_STEP_WORD][7:4];
    cfg.leak_shift = words[ADAPT_STEP_WORD][11:8];
    cfg.cma_radius = words[CMA_RADIUS_WORD][15:0];
    cfg.cma_threshold = words[CMA_SWITCH_WORD][15:0];
    cfg.cma_intervals = words[CMA_SWITCH_WORD][23:16];
    cfg.degen_threshold = words[DEGEN_CFG_WORD][11:0];
    return cfg;
  endfunction

  function automatic logic [COUNT_W-1:0] count_step(input logic [COUNT_W-1:0] count,
                                                    input logic increment, input logic clear);
    if (clear) return COUNT_W'(increment);
    if (increment && count != '1) return count + 1'b1;
    return count;
  endfunction

  function automatic logic [WORD_W-1:0] select_coef(
      input coef_bank_t bank, input logic [2:0] sc_index, input logic [1:0] row_index,
      input logic [2:0] tap_index);
    coef_set_t set;
    coef_row_t row;
    coef_t tap;
    set = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (sc_index == 3'(sc)) set |= bank[sc];
    end
    row = set[row_index];
    tap = '0;
    for (int index = 0; index < NUM_TAPS; index++) begin
      if (tap_index == 3'(index)) tap |= row[index];
    end
    return coef_word(tap);
  endfunction

  logic setup_mapped;
  logic setup_read_only;
  logic [WORD_ADDR_W-1:0] word_address;
  logic access_mapped;
  logic access_read_only;

  logic [FRAME_COUNT_W-1:0] frame_count;
  logic first_clock;
  logic marker_q;
  logic commit_taken;
  logic hold_window;

  logic access;
  logic complete;
  logic error;
  logic write_ok;
  logic read_ok;
  logic [WORD_W-1:0] byte_enable;
  coef_t coef_data;
  coef_t coef_enable;
  logic [WORD_W-1:0] read_data;

  logic [1:0] region;
  logic [1:0] block;
  logic [5:0] global_index;
  logic [2:0] block_sc;
  logic [2:0] slot;
  logic [2:0] coef_sc;
  logic [1:0] coef_row;
  logic [2:0] coef_tap;

  logic global_write;
  logic sc_write;
  logic coef_write;
  logic commit_write;

  global_words_t global_shadow;
  sc_words_t sc_shadow;
  coef_bank_t coef_shadow;
  logic request_q;
  logic [NUM_SC-1:0] load_request_q;
  logic request_next;
  logic [NUM_SC-1:0] load_request_next;

  sc_cfg_array_t active_sc;
  fo_cfg_t active_fo;
  cpr_cfg_t active_cpr;
  adapt_cfg_t active_adapt;
  logic [NUM_SC-1:0] active_load;

  status_t status_q;
  status_t status_view;
  logic [NUM_SC-1:0][COUNT_W-1:0] slip_count;
  logic [NUM_SC-1:0][COUNT_W-1:0] reseed_count;
  logic [NUM_SC-1:0] slip_clear;
  logic [NUM_SC-1:0] reseed_clear;

  global_words_t global_view;
  logic [NUM_SC-1:0][SC_WORDS-1:0][WORD_W-1:0] sc_view;

  // address decode in the setup phase
  always_comb begin
    setup_mapped = 1'b0;
    setup_read_only = 1'b0;
    case (paddr[11:10])
      REGION_MAIN: begin
        if (paddr[9:8] == BLOCK_GLOBAL) begin
          setup_mapped = 32'(paddr[7:2]) < GLOBAL_WORDS;
          setup_read_only = 32'(paddr[7:2]) inside {ID_WORD, STATUS_WORD, FO_FREQ_WORD};
        end else if (paddr[9:8] == BLOCK_SUBCARRIER) begin
          setup_mapped = 32'(paddr[7:5]) < NUM_SC && 32'(paddr[4:2]) < SC_WORDS;
          setup_read_only = 32'(paddr[4:2]) != SC_CFG_SLOT;
        end
      end
      REGION_PROGRAMMED: setup_mapped = 32'(paddr[9:7]) < NUM_SC && 32'(paddr[4:2]) < NUM_TAPS;
      REGION_ADAPTED: begin
        setup_mapped = 32'(paddr[9:7]) < NUM_SC && 32'(paddr[4:2]) < NUM_TAPS;
        setup_read_only = 1'b1;
      end
      default: ;
    endcase
    if (paddr[1:0] != 2'b00) setup_mapped = 1'b0;
  end

  // These registers have no reset so that a transfer left waiting through presetn
  // completes on its own address. Every access phase follows a clock with psel high.
  always_ff @(posedge clk) begin
    if (psel) begin
      word_address <= paddr[APB_ADDR_W-1:2];
      access_mapped <= setup_mapped;
      access_read_only <= setup_read_only;
    end
  end

  // The marker is set through reset, so clock 0 carries the reset commit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_count <= '0;
      first_clock <= 1'b1;
      marker_q <= 1'b1;
    end else begin
      frame_count <= frame_count + 1'b1;
      first_clock <= 1'b0;
      marker_q <= frame_count == FRAME_COUNT_W'(SUPERFRAME_CLOCKS - 1) && presetn && request_next;
    end
  end

  assign commit_taken = rst_n && marker_q;

  // the count rests at zero during reset, when writes must still complete
  assign hold_window = rst_n && frame_count < FRAME_COUNT_W'(2);
  assign marker = marker_q;

  // access phase
  assign access = psel && penable;
  assign complete = presetn && access && !(pwrite && hold_window);
  assign error = !access_mapped || (pwrite && access_read_only);
  assign write_ok = complete && pwrite && !error;
  assign read_ok = complete && !pwrite && !error;

  assign pready = complete;
  assign pslverr = complete && error;
  assign prdata = read_ok ? read_data : '0;

  always_comb begin
    for (int index = 0; index < STRB_W; index++) byte_enable[8*index+:8] = {8{pstrb[index]}};
  end

  assign coef_data.re = pwdata[COEF_W-1:0];
  assign coef_data.im = pwdata[HALF_W+:COEF_W];
  assign coef_enable.re = byte_enable[COEF_W-1:0];
  assign coef_enable.im = byte_enable[HALF_W+:COEF_W];

  assign region = word_address[9:8];
  assign block = word_address[7:6];
  assign global_index = word_address[5:0];
  assign block_sc = word_address[5:3];
  assign slot = word_address[2:0];
  assign coef_sc = word_address[7:5];
  assign coef_row = word_address[4:3];
  assign coef_tap = word_address[2:0];

  assign global_write = write_ok && region == REGION_MAIN && block == BLOCK_GLOBAL;
  assign sc_write = write_ok && region == REGION_MAIN && block == BLOCK_SUBCARRIER;
  assign coef_write = write_ok && region == REGION_PROGRAMMED;
  assign commit_write = global_write && global_index == 6'(COMMIT_WORD);

  // shadow registers
  always_ff @(posedge clk) begin
    if (!presetn) begin
      global_shadow <= global_defaults();
      for (int sc = 0; sc < NUM_SC; sc++) sc_shadow[sc] <= SC_CFG_RESET;
      coef_shadow <= coef_defaults();
    end else begin
      for (int index = 0; index < GLOBAL_WORDS; index++) begin
        if (global_write && global_index == 6'(index)) begin
          global_shadow[index] <=
              merge(global_shadow[index], pwdata, byte_enable & global_mask(index));
        end
      end
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (sc_write && block_sc == 3'(sc) && slot == 3'(SC_CFG_SLOT)) begin
          sc_shadow[sc] <= merge(sc_shadow[sc], pwdata, byte_enable & SC_CFG_MASK);
        end
        for (int row = 0; row < NUM_ROWS; row++) begin
          for (int tap = 0; tap < NUM_TAPS; tap++) begin
            if (coef_write && coef_sc == 3'(sc) && coef_row == 2'(row) && coef_tap == 3'(tap)) begin
              coef_shadow[sc][row][tap] <= (coef_shadow[sc][row][tap] & ~coef_enable)
                  | (coef_data & coef_enable);
            end
          end
        end
      end
    end
  end

  // Load bits are written plainly while no request is pending and ORed into the
  // mask while one is. The commit clears both.
  always_comb begin
    request_next = request_q;
    load_request_next = load_request_q;
    if (commit_taken) begin
      request_next = 1'b0;
      load_request_next = '0;
    end
    if (commit_write) begin
      if (pstrb[1]) begin
        load_request_next = pwdata[LOAD_LSB+:NUM_SC] | (request_q ? load_request_q : '0);
      end
      if (pstrb[0] && pwdata[0]) request_next = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      request_q <= 1'b0;
      load_request_q <= '0;
    end else begin
      request_q <= request_next;
      load_request_q <= load_request_next;
    end
  end

  // active configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_sc <= decode_sc(global_defaults(), {NUM_SC{SC_CFG_RESET}});
      active_fo <= decode_fo(global_defaults());
      active_cpr <= decode_cpr(global_defaults());
      active_adapt <= decode_adapt(global_defaults());
      active_load <= '1;
    end else if (commit_taken) begin
      active_sc <= decode_sc(global_shadow, sc_shadow);
      active_fo <= decode_fo(global_shadow);
      active_cpr <= decode_cpr(global_shadow);
      active_adapt <= decode_adapt(global_shadow);
      active_load <= first_clock ? '1 : load_request_q;
    end
  end

  assign cfg_if.sc = active_sc;
  assign cfg_if.fo = active_fo;
  assign cfg_if.cpr = active_cpr;
  assign cfg_if.adapt = active_adapt;
  assign cfg_if.load = active_load;
  assign cfg_if.coef = coef_shadow;

  // status stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q.fo_locked <= status_if.fo_locked;
      status_q.fo_freq <= status_if.fo_freq;
      status_q.phase_valid <= status_if.phase_valid;
      status_q.reference_sc <= status_if.reference_sc;
      status_q.mode <= status_if.mode;
      status_q.acquiring <= status_if.acquiring;
      status_q.tracking <= status_if.tracking;
      status_q.failed <= status_if.failed;
      status_q.pilot_sync <= status_if.pilot_sync;
      status_q.snr <= status_if.snr;
      status_q.weight <= status_if.weight;
      status_q.offset <= status_if.offset;
    end
  end

  // slip and re-seed counters
  assign slip_clear = global_write && global_index == 6'(COUNT_CLEAR_WORD) && pstrb[0] ?
      pwdata[0+:NUM_SC] : '0;
  assign reseed_clear = global_write && global_index == 6'(COUNT_CLEAR_WORD) && pstrb[1] ?
      pwdata[RESEED_CLEAR_LSB+:NUM_SC] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slip_count   <= '0;
      reseed_count <= '0;
    end else begin
      for (int sc = 0; sc < NUM_SC; sc++) begin
        slip_count[sc]   <= count_step(slip_count[sc], status_if.slip[sc], slip_clear[sc]);
        reseed_count[sc] <= count_step(reseed_count[sc], status_if.reseed[sc], reseed_clear[sc]);
      end
    end
  end

  // A read in a clock with rst_n low returns the reset value, also in the first
  // clock of a reset, before the status registers have cleared. The adapted taps
  // read the identity then.
  assign status_view = rst_n ? status_q : '0;

  // read views
  always_comb begin
    global_view = global_shadow;
    global_view[ID_WORD] = {ID_TAG, 8'(NUM_SC), REVISION};
    global_view[COMMIT_WORD] = '0;
    global_view[COMMIT_WORD][0] = request_q;
    global_view[COMMIT_WORD][LOAD_LSB+:NUM_SC] = load_request_q;
    global_view[STATUS_WORD] = '0;
    global_view[STATUS_WORD][0] = status_view.fo_locked;
    global_view[STATUS_WORD][1] = request_q;
    global_view[STATUS_WORD][2] = status_view.phase_valid;
    global_view[STATUS_WORD][6:4] = status_view.reference_sc;
    global_view[FO_FREQ_WORD] = WORD_W'(status_view.fo_freq);
    global_view[COUNT_CLEAR_WORD] = '0;
  end

  always_comb begin
    sc_view = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      sc_view[sc][SC_CFG_SLOT] = sc_shadow[sc];
      sc_view[sc][SC_STATE_SLOT][1:0] = status_view.mode[sc];
      sc_view[sc][SC_STATE_SLOT][2] = status_view.acquiring[sc];
      sc_view[sc][SC_STATE_SLOT][3] = status_view.tracking[sc];
      sc_view[sc][SC_STATE_SLOT][4] = status_view.failed[sc];
      sc_view[sc][SC_STATE_SLOT][5] = rst_n && active_sc[sc].enable;
      sc_view[sc][SC_STATE_SLOT][6] = status_view.pilot_sync[sc][POL_X];
      sc_view[sc][SC_STATE_SLOT][7] = status_view.pilot_sync[sc][POL_Y];
      sc_view[sc][SC_STATE_SLOT][8] = rst_n && status_view.reference_sc == 3'(sc);
      sc_view[sc][SC_SNR_SLOT] = WORD_W'(status_view.snr[sc]);
      sc_view[sc][SC_WEIGHT_SLOT] = WORD_W'(status_view.weight[sc]);
      sc_view[sc][SC_SLIPS_SLOT] = rst_n ? WORD_W'(slip_count[sc]) : '0;
      sc_view[sc][SC_RESEEDS_SLOT] = rst_n ? WORD_W'(reseed_count[sc]) : '0;
      sc_view[sc][SC_OFFSET_SLOT] = WORD_W'(status_view.offset[sc]);
    end
  end

  // read select
  always_comb begin
    read_data = '0;
    case (region)
      REGION_MAIN: begin
        if (block == BLOCK_GLOBAL) begin
          for (int index = 0; index < GLOBAL_WORDS; index++) begin
            if (global_index == 6'(index)) read_data |= global_view[index];
          end
        end else if (block == BLOCK_SUBCARRIER) begin
          for (int sc = 0; sc < NUM_SC; sc++) begin
            for (int index = 0; index < SC_WORDS; index++) begin
              if (block_sc == 3'(sc) && slot == 3'(index)) read_data |= sc_view[sc][index];
            end
          end
        end
      end
      REGION_PROGRAMMED: read_data = select_coef(coef_shadow, coef_sc, coef_row, coef_tap);
      REGION_ADAPTED: begin
        read_data = rst_n ? select_coef(status_if.coef, coef_sc, coef_row, coef_tap) :
            select_coef(coef_defaults(), coef_sc, coef_row, coef_tap);
      end
      default: ;
    endcase
  end

endmodule
