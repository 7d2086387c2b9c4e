module mh_bps_checker
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    // same modports as the unit, read only
    mh_sym_if.sink   in_if,
    mh_bps_if.source out_if
);

  localparam int LAT_INPUT = LAT_EQ + LAT_FO;
  localparam int LOOK_AHEAD = BPS_WINDOW_BLOCKS / 2;
  localparam int HISTORY = LAT_BPS + LOOK_AHEAD;
  localparam int WINDOW_FIRST = LAT_BPS - LOOK_AHEAD - 1;
  localparam int WINDOW_LAST = LAT_BPS + LOOK_AHEAD - 1;
  localparam int ERR_SQUARE_MAX = BPS_ERR_MAX * BPS_ERR_MAX;
  localparam int QUALITY_MAX =
      NUM_LANES * BPS_WINDOW_BLOCKS * ((2 * NUM_POL * ERR_SQUARE_MAX) >> BPS_DIST_SHIFT);

  int unsigned settle_count;
  logic [LAT_BPS-1:0] marker_history;
  logic [NUM_SC-1:0][HISTORY-1:0] valid_history;
  logic [NUM_SC-1:0][LAT_BPS-1:0][TAG_W-1:0] tag_history;

  // Inputs of recent clocks, cleared on rst_n like the unit, so the expected outputs of the
  // first blocks after a reset are the reset values.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_count <= '0;
      marker_history <= '0;
      valid_history <= '0;
      tag_history <= '0;
    end else begin
      if (settle_count != LAT_INPUT) begin
        settle_count <= settle_count + 1;
      end
      marker_history <= {marker_history[LAT_BPS-2:0], in_if.marker};
      for (int sc = 0; sc < NUM_SC; sc++) begin
        valid_history[sc] <= {valid_history[sc][HISTORY-2:0], in_if.lane_valid[sc][0]};
        tag_history[sc]   <= {tag_history[sc][LAT_BPS-2:0], in_if.tag[sc][0]};
      end
    end
  end

  a_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_if.marker == marker_history[LAT_BPS-1]);

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    a_lanes_share_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_if.lane_valid[sc] == {NUM_LANES{in_if.lane_valid[sc][0]}});

    a_lanes_share_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_if.tag[sc] == {NUM_LANES{in_if.tag[sc][0]}});

    // the window of the first blocks relies on upstream clearing its pipeline on rst_n
    a_invalid_before_word_0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        settle_count < LAT_INPUT |-> in_if.lane_valid[sc] == '0);

    a_valid_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_if.valid[sc] == valid_history[sc][LAT_BPS-1]);

    a_tag_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_if.tag[sc] == tag_history[sc][LAT_BPS-1]);

    a_empty_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_history[sc][WINDOW_LAST:WINDOW_FIRST] == '0 |->
        out_if.index[sc] == '0 && out_if.quality[sc] == '0);

    a_quality_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_if.quality[sc] <= QUAL_W'(QUALITY_MAX));

    a_result_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {out_if.valid[sc], out_if.index[sc], out_if.quality[sc], out_if.tag[sc]}
    ));
  end

endmodule

bind mh_bps mh_bps_checker #(
    .NUM_SC(NUM_SC)
) u_bps_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .in_if (in_if),
    .out_if(out_if)
);
