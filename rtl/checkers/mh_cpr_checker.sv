module mh_cpr_checker
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SC-1:0] in_valid,
    input logic [NUM_SC-1:0][NUM_LANES-1:0] out_valid,
    input logic commit_marker,
    input sc_cfg_t [NUM_SC-1:0] sc_cfg
);

  localparam int HISTORY = 128;
  localparam int SETTLE_WORDS = LAT_TOTAL + MAX_SKEW_WORDS + 4;
  localparam int WORD_W = 32;

  logic [WORD_W-1:0] word;
  logic commit_seen;
  logic [WORD_W-1:0] last_commit;
  logic [NUM_SC-1:0] valid_history[HISTORY];
  logic [NUM_SC-1:0] enable_history[HISTORY];
  logic [SKEW_W-1:0] skew_history[HISTORY][NUM_SC];

  // input history by word index
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word <= '0;
      commit_seen <= 1'b0;
      last_commit <= '0;
    end else begin
      word <= word + 1'b1;
      if (commit_marker) begin
        commit_seen <= 1'b1;
        last_commit <= word;
      end
      valid_history[word%HISTORY] <= in_valid;
    end
  end

  // the active configuration changes at the end of the commit clock, so it is sampled a clock late
  logic [WORD_W-1:0] word_delayed;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_delayed <= '0;
    end else begin
      word_delayed <= word;
      for (int sc = 0; sc < NUM_SC; sc++) begin
        enable_history[word_delayed%HISTORY][sc] <= sc_cfg[sc].enable;
        skew_history[word_delayed%HISTORY][sc]   <= sc_cfg[sc].skew;
      end
    end
  end

  // expected lane valids away from configuration changes
  logic check_now;
  logic [NUM_SC-1:0][NUM_LANES-1:0] expected_valid;
  logic [WORD_W-1:0] output_word;

  assign output_word = word - LAT_TOTAL;
  assign check_now = commit_seen && (word >= WORD_W'(SETTLE_WORDS + 2))
      && (output_word >= last_commit + WORD_W'(SETTLE_WORDS));

  always_comb begin
    expected_valid = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [WORD_W-1:0] position;
        logic [WORD_W-1:0] source;
        position = output_word * NUM_LANES + WORD_W'(lane);
        source = position - WORD_W'(skew_history[output_word%HISTORY][sc]);
        expected_valid[sc][lane] = valid_history[(source/NUM_LANES)%HISTORY][sc]
            && enable_history[output_word%HISTORY][sc];
      end
    end
  end

  // latency is 40 clocks plus the committed skew at every clock
  property p_latency;
    @(posedge clk) disable iff (!rst_n) check_now |-> out_valid == expected_valid;
  endproperty

  a_latency :
  assert property (p_latency)
  else
    $error(
        "mh_cpr_checker: out_valid %h, expected %h at word %0d", out_valid, expected_valid, word
    );

  // nothing leaves the block during datapath reset
  property p_quiet_in_reset;
    @(posedge clk) !rst_n |=> out_valid == '0 || !rst_n;
  endproperty

  a_quiet_in_reset :
  assert property (p_quiet_in_reset);

endmodule

bind mh_cpr mh_cpr_checker #(
    .NUM_SC(NUM_SC)
) u_mh_cpr_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .out_valid    (out_valid),
    .commit_marker(commit_marker),
    .sc_cfg       (cfg_bus.sc)
);
