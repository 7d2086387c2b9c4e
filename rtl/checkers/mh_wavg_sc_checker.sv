module mh_wavg_sc_checker
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             decide,
    input logic                             pending,
    input logic                             waiting,
    input logic                             failed,
    input logic                             restoring,
    input logic                             excluded,
    input logic [NUM_LANES-1:0]             can_anchor,
    input logic [NUM_LANES-1:0][QUAL_W-1:0] in_quality,
    input logic [         15:0]             anchor_quality
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // a request is kept until its wait has ended, and keeps the subcarrier restoring meanwhile
  a_request_waits :
  assert property (decide && pending && waiting |=> pending);

  a_request_restores :
  assert property (decide && pending && !failed |=> restoring);

  // an excluded subcarrier or a block above the variance threshold never anchors
  a_excluded_no_anchor :
  assert property (excluded |-> can_anchor == '0);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_noisy_no_anchor :
    assert property (in_quality[lane] > QUAL_W'(anchor_quality) |-> !can_anchor[lane]);
  end

endmodule

bind mh_wavg_sc mh_wavg_sc_checker u_mh_wavg_sc_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .decide        (decide),
    .pending       (pending),
    .waiting       (wait_left != '0),
    .failed        (state == FAILED),
    .restoring     (state == RESTORING),
    .excluded      (excluded),
    .can_anchor    (can_anchor),
    .in_quality    (in_quality),
    .anchor_quality(anchor_quality)
);
