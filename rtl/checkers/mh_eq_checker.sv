module mh_eq_checker
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    // same modports as the unit, read only
    mh_sample_if.sink in_if,
    mh_coef_if.sink   coef_if,
    mh_sym_if.source  out_if
);

  logic [TAG_W-1:0] word_count;
  logic [LAT_EQ-1:0][TAG_W-1:0] tag_delay;
  logic [LAT_EQ-1:0] marker_delay;
  logic [LAT_EQ-1:0][NUM_SC-1:0] valid_delay;
  logic [LAT_EQ-1:0][NUM_SC-1:0][NUM_LANES-1:0] pilot_delay;
  logic [NUM_SC-1:0] pair_matches;

  // word count and input fields delayed by the schedule latency, zero before word 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_count <= '0;
      tag_delay <= '0;
      marker_delay <= '0;
      valid_delay <= '0;
      pilot_delay <= '0;
    end else begin
      word_count <= word_count + TAG_W'(1);
      tag_delay <= {tag_delay[LAT_EQ-2:0], word_count};
      marker_delay <= {marker_delay[LAT_EQ-2:0], in_if.marker};
      valid_delay <= {valid_delay[LAT_EQ-2:0], in_if.valid};
      pilot_delay <= {pilot_delay[LAT_EQ-2:0], in_if.pilot};
    end
  end

  // the multipliers read c + d and d - c from the pair fields instead of forming them
  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      pair_matches[sc] = 1'b1;
      for (int row = 0; row < NUM_ROWS; row++) begin
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          if (coef_if.pair[sc][row][tap].sum != (COEF_W + 1)'(coef_if.coef[sc][row][tap].re) +
              (COEF_W + 1)'(coef_if.coef[sc][row][tap].im)) begin
            pair_matches[sc] = 1'b0;
          end
          if (coef_if.pair[sc][row][tap].diff != (COEF_W + 1)'(coef_if.coef[sc][row][tap].im) -
              (COEF_W + 1)'(coef_if.coef[sc][row][tap].re)) begin
            pair_matches[sc] = 1'b0;
          end
        end
      end
    end
  end

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_if.marker == marker_delay[LAT_EQ-1]);

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    a_valid_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_if.lane_valid[sc] == {NUM_LANES{valid_delay[LAT_EQ-1][sc]}});

    a_pilot_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_if.pilot[sc] == pilot_delay[LAT_EQ-1][sc]);

    a_coef_pair :
    assert property (@(posedge clk) disable iff (!rst_n) pair_matches[sc]);

    a_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_if.tag[sc] == {NUM_LANES{tag_delay[LAT_EQ-1]}});
  end

endmodule

bind mh_eq mh_eq_checker #(
    .NUM_SC(NUM_SC)
) u_eq_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .in_if  (in_if),
    .coef_if(coef_if),
    .out_if (out_if)
);
