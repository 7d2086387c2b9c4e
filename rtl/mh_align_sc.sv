module mh_align_sc
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 block_valid,
    input logic   [INDEX_W-1:0] block_index,
    input logic   [ QUAL_W-1:0] block_quality,
    input logic   [  TAG_W-1:0] block_tag,
    input logic                 block_marker,
    input logic   [ SKEW_W-1:0] skew,
    input phase_t               offset,

    input logic      [NUM_LANES-1:0]            in_valid,
    input logic      [NUM_LANES-1:0]            in_pilot,
    input logic      [NUM_LANES-1:0][TAG_W-1:0] in_tag,
    input sym_pair_t                            in_data,

    output logic        [NUM_LANES-1:0]             phase_valid,
    output lane_phase_t                             phase,
    output logic        [NUM_LANES-1:0][QUAL_W-1:0] phase_quality,
    output logic        [NUM_LANES-1:0][ TAG_W-1:0] phase_tag,
    output logic        [NUM_LANES-1:0]             phase_pilot,
    output logic                                    phase_restart,

    output logic      [NUM_LANES-1:0]            out_valid,
    output logic      [NUM_LANES-1:0]            out_pilot,
    output logic      [NUM_LANES-1:0][TAG_W-1:0] out_tag,
    output sym_pair_t                            out_data
);

  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int HISTORY = MAX_SKEW_WORDS + 1;
  localparam int BACK_W = $clog2(HISTORY);
  localparam int WORD_SKEW_W = SKEW_W - LANE_W;
  localparam int POSITION_W = BACK_W + LANE_W;
  localparam int STEP_SHIFT = $clog2(TEST_PHASE_STEP);
  localparam int QUARTER_W = $clog2(QUARTER_TURN);

  typedef struct packed {
    logic valid;
    logic [NUM_LANES-1:0] pilot;
    logic [QUAL_W-1:0] quality;
    logic [TAG_W-1:0] tag;
    phase_t unwrapped;
  } block_t;

  // the pilot strobes wait for their block's phase
  logic [LAT_BPS-1:0][NUM_LANES-1:0] pilot_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_pipe <= '0;
    end else begin
      pilot_pipe <= {pilot_pipe[LAT_BPS-2:0], in_pilot};
    end
  end

  // unwrap
  block_t [HISTORY-1:0] history;
  logic signed [INDEX_W-1:0] test_step;
  phase_t test_phase;
  phase_t difference;
  phase_t unwrap_next;

  assign test_step = {~block_index[INDEX_W-1], block_index[INDEX_W-2:0]};
  assign test_phase = {
    {(PHASE_W - INDEX_W - STEP_SHIFT) {test_step[INDEX_W-1]}}, test_step, STEP_SHIFT'(0)
  };
  assign difference = test_phase - history[0].unwrapped;

  // the quarter-turn rule is the low ten bits of the difference read as a signed step
  assign unwrap_next = history[0].unwrapped
      + {{(PHASE_W - QUARTER_W){difference[QUARTER_W-1]}}, difference[QUARTER_W-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
    end else begin
      history[0].valid <= block_valid;
      history[0].pilot <= pilot_pipe[LAT_BPS-1];
      history[0].quality <= block_quality;
      history[0].tag <= block_tag;
      if (block_valid) begin
        history[0].unwrapped <= unwrap_next;
      end
      for (int back = 1; back < HISTORY; back++) history[back] <= history[back-1];
    end
  end

  // skew state of the latest commit
  logic [SKEW_W-1:0] skew_old;
  logic [SKEW_W-1:0] skew_new;
  logic [BACK_W-1:0] words_since;
  logic live;
  logic changed;

  logic [SKEW_W-1:0] active_skew_old;
  logic [SKEW_W-1:0] active_skew_new;
  logic [BACK_W-1:0] active_words_since;
  logic active_live;
  logic active_changed;

  always_comb begin
    if (block_marker) begin
      active_skew_old = skew_new;
      active_skew_new = skew;
      active_words_since = '0;
      active_live = 1'b1;
      active_changed = live && (skew != skew_new);
    end else begin
      active_skew_old = skew_old;
      active_skew_new = skew_new;
      active_words_since = words_since;
      active_live = live;
      active_changed = changed;
    end
  end

  // words since the commit saturate once no position can still use the old skew
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skew_old <= '0;
      skew_new <= '0;
      words_since <= BACK_W'(MAX_SKEW_WORDS);
      live <= 1'b0;
      changed <= 1'b0;
    end else begin
      skew_old <= active_skew_old;
      skew_new <= active_skew_new;
      live <= active_live;
      changed <= active_changed;
      if (active_words_since != BACK_W'(MAX_SKEW_WORDS)) begin
        words_since <= active_words_since + 1'b1;
      end else begin
        words_since <= active_words_since;
      end
    end
  end

  // lane map of the output word
  logic [NUM_LANES-1:0] lane_old;
  logic [NUM_LANES-1:0] lane_allowed;
  logic [NUM_LANES-1:0][BACK_W-1:0] lane_back;
  logic [NUM_LANES-1:0][LANE_W-1:0] lane_source;
  logic [WORD_SKEW_W-1:0] read_back;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [POSITION_W-1:0] position;
      logic [SKEW_W-1:0] lane_skew;

      position = {active_words_since, LANE_W'(lane)};
      lane_old[lane] = position < POSITION_W'(active_skew_old);
      lane_skew = lane_old[lane] ? active_skew_old : active_skew_new;
      lane_allowed[lane] = active_live && (lane_old[lane] || position >= POSITION_W'(active_skew_new));
      lane_back[lane] = BACK_W'((POSITION_W'(lane_skew) + POSITION_W'(NUM_LANES - 1 - lane)) >> LANE_W);
      lane_source[lane] = LANE_W'(lane) - lane_skew[LANE_W-1:0];
    end
    read_back = lane_old[NUM_LANES-1] ? active_skew_old[SKEW_W-1:LANE_W] : active_skew_new[SKEW_W-1:LANE_W];
  end

  logic [NUM_LANES-1:0] map_allowed;
  logic [NUM_LANES-1:0] map_held;
  logic [NUM_LANES-1:0][BACK_W-1:0] map_back;
  logic [NUM_LANES-1:0][LANE_W-1:0] map_source;
  logic [WORD_SKEW_W-1:0] map_read_back;
  logic map_restart;

  // old lanes of the switch word come from the word before the commit, which the data path still holds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_allowed <= '0;
      map_held <= '0;
      map_back <= '0;
      map_source <= '0;
      map_read_back <= '0;
      map_restart <= 1'b0;
    end else begin
      map_allowed <= lane_allowed;
      map_held <= lane_old & {NUM_LANES{~lane_old[NUM_LANES-1]}};
      map_back <= lane_back;
      map_source <= lane_source;
      map_read_back <= read_back;
      map_restart <= active_changed && (active_words_since == BACK_W'(active_skew_old[SKEW_W-1:LANE_W]));
    end
  end

  // phase select
  logic [NUM_LANES-1:0] select_valid;
  lane_phase_t select_unwrapped;
  logic [NUM_LANES-1:0][QUAL_W-1:0] select_quality;
  logic [NUM_LANES-1:0][TAG_W-1:0] select_tag;
  logic [NUM_LANES-1:0] select_pilot;
  logic select_restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid <= '0;
      select_unwrapped <= '0;
      select_quality <= '0;
      select_tag <= '0;
      select_pilot <= '0;
      select_restart <= 1'b0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        select_valid[lane] <= history[map_back[lane]].valid && map_allowed[lane];
        select_unwrapped[lane] <= history[map_back[lane]].unwrapped;
        select_quality[lane] <= history[map_back[lane]].quality;
        select_tag[lane] <= history[map_back[lane]].tag;
        select_pilot[lane] <= history[map_back[lane]].pilot[map_source[lane]];
      end
      select_restart <= map_restart;
    end
  end

  // offset removal
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_valid <= '0;
      phase <= '0;
      phase_quality <= '0;
      phase_tag <= '0;
      phase_pilot <= '0;
      phase_restart <= 1'b0;
    end else begin
      phase_valid <= select_valid;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        phase[lane] <= select_unwrapped[lane] - offset;
      end
      phase_quality <= select_quality;
      phase_tag <= select_tag;
      phase_pilot <= select_pilot;
      phase_restart <= select_restart;
    end
  end

  // data delay
  mh_align_data u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_pilot     (in_pilot),
      .in_tag       (in_tag),
      .in_data      (in_data),
      .map_allowed  (map_allowed),
      .map_held     (map_held),
      .map_back     (map_back),
      .map_source   (map_source),
      .map_read_back(map_read_back),
      .out_valid    (out_valid),
      .out_pilot    (out_pilot),
      .out_tag      (out_tag),
      .out_data     (out_data)
  );

endmodule
