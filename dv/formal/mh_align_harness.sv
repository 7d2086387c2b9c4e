module mh_align_harness
  import mh_pkg::*;
(
    input logic clk,

    input logic                 marker,
    input logic   [ SKEW_W-1:0] skew,
    input logic                 block_valid,
    input logic   [INDEX_W-1:0] block_index,
    input logic   [ QUAL_W-1:0] block_quality,
    input phase_t               offset
);

  localparam int CLOCK_W = 8;
  localparam int SPACING = 32;
  localparam int POSITION_W = CLOCK_W + 4;
  localparam int NUMBER_W = 8;

  typedef logic signed [POSITION_W-1:0] position_t;
  typedef logic [NUMBER_W-1:0] number_t;

  logic started = 1'b0;
  logic rst_n;

  // first clock is the reset clock
  assign rst_n = started;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Word n enters the data path in clock n after reset with every lane valid, and its block follows
  // LAT_BPS clocks later. Each symbol of the X polarization carries the low bits of its own number,
  // 4n + lane, which tell apart every symbol that an output word can hold.
  logic [CLOCK_W-1:0] clock_count;
  logic [NUM_LANES-1:0][TAG_W-1:0] in_tag;
  sym_pair_t in_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clock_count <= '0;
    end else if (clock_count != '1) begin
      clock_count <= clock_count + 1'b1;
    end
  end

  always_comb begin
    in_data = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      in_tag[lane] = TAG_W'(clock_count);
      in_data[0][lane].re = SYM_W'(number_t'(4 * clock_count + lane));
    end
  end

  // The reset commit rides the block of word 0, and later commits are at least SPACING words apart,
  // far closer than the superframe allows.
  logic [CLOCK_W-1:0] since_marker;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_marker <= '0;
    end else if (marker) begin
      since_marker <= '0;
    end else if (since_marker != '1) begin
      since_marker <= since_marker + 1'b1;
    end
  end

  always_comb begin
    assume (!rst_n || clock_count != CLOCK_W'(LAT_BPS) || marker);
    assume (!rst_n || !marker || clock_count == CLOCK_W'(LAT_BPS) || (clock_count > CLOCK_W'(LAT_BPS)
        && since_marker >= CLOCK_W'(SPACING)));
  end

  logic [NUM_LANES-1:0] phase_valid;
  lane_phase_t phase;
  logic [NUM_LANES-1:0][QUAL_W-1:0] phase_quality;
  logic [NUM_LANES-1:0][TAG_W-1:0] phase_tag;
  logic [NUM_LANES-1:0] phase_pilot;
  logic phase_restart;
  logic [NUM_LANES-1:0] out_valid;
  logic [NUM_LANES-1:0] out_pilot;
  logic [NUM_LANES-1:0][TAG_W-1:0] out_tag;
  sym_pair_t out_data;

  mh_align_sc u_sc (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_valid  (block_valid),
      .block_index  (block_index),
      .block_quality(block_quality),
      .block_tag    (TAG_W'(clock_count - CLOCK_W'(LAT_BPS))),
      .block_marker (marker),
      .skew         (skew),
      .offset       (offset),
      .in_valid     ('1),
      .in_pilot     ('0),
      .in_tag       (in_tag),
      .in_data      (in_data),
      .phase_valid  (phase_valid),
      .phase        (phase),
      .phase_quality(phase_quality),
      .phase_tag    (phase_tag),
      .phase_pilot  (phase_pilot),
      .phase_restart(phase_restart),
      .out_valid    (out_valid),
      .out_pilot    (out_pilot),
      .out_tag      (out_tag),
      .out_data     (out_data)
  );

  // latest commit, as word number and skews
  logic commit_seen;
  position_t commit_word;
  position_t skew_old;
  position_t skew_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_seen <= 1'b0;
      commit_word <= '0;
      skew_old <= '0;
      skew_new <= '0;
    end else if (marker) begin
      commit_seen <= 1'b1;
      commit_word <= position_t'(clock_count) - position_t'(LAT_BPS);
      skew_old <= skew_new;
      skew_new <= position_t'(skew);
    end
  end

  // expected lanes of the output word, and the symbol each one carries
  position_t out_word;
  position_t source[NUM_LANES];
  logic [NUM_LANES-1:0] expected;
  logic [NUM_LANES-1:0] carried;

  assign out_word = position_t'(clock_count) - position_t'(LAT_ALIGN_DATA);

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      position_t position;
      logic old_lane;
      position = 4 * out_word + position_t'(lane);
      old_lane = position < 4 * commit_word + skew_old;
      source[lane] = old_lane ? position - skew_old : position - skew_new;
      expected[lane] = commit_seen && source[lane] >= 0 && (old_lane || source[lane] >= 4 * commit_word);
      carried[lane] = out_data[0][lane].re[NUMBER_W-1:0] == number_t'(source[lane]);
    end
  end

  // Each valid lane must carry a later symbol than the one before it, within half the number range.
  logic any_delivered;
  number_t last;
  logic order_ok;

  always_comb begin
    number_t previous;
    number_t step;
    logic known;
    previous = last;
    known = any_delivered;
    order_ok = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (out_valid[lane]) begin
        step = out_data[0][lane].re[NUMBER_W-1:0] - previous;
        if (known && (step == '0 || step[NUMBER_W-1])) order_ok = 1'b0;
        previous = out_data[0][lane].re[NUMBER_W-1:0];
        known = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_delivered <= 1'b0;
      last <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (out_valid[lane]) begin
          any_delivered <= 1'b1;
          last <= out_data[0][lane].re[NUMBER_W-1:0];
        end
      end
    end
  end

  // the gap and the resumption, the symbol of each lane, and the order
  assert property (@(posedge clk) !rst_n || out_valid == expected);
  assert property (@(posedge clk) !rst_n || (out_valid & ~carried) == '0);
  assert property (@(posedge clk) !rst_n || order_ok);

endmodule
