module mh_slice_pilot_checker
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    check,
    input logic                    sync_now,
    input logic                    paused_matches,
    input logic                    run_on_matches,
    input logic [PILOT_FILL_W-1:0] paused_fill,
    input logic [PILOT_FILL_W-1:0] run_on_fill,
    input logic [      LFSR_W-1:0] lfsr,
    input logic [      LFSR_W-1:0] run_on_lfsr,
    input logic [  QUADRANT_W-1:0] correction,
    input logic [  QUADRANT_W-1:0] run_on_correction
);

  // the run-on bank refills on its own, so it can never be ahead of the paused bank
  a_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n) paused_fill >= run_on_fill);

  // a pilot that confirms one candidate alone leaves a single sequence
  a_candidates_join :
  assert property (@(posedge clk) disable iff (!rst_n)
      check && sync_now && paused_matches != run_on_matches |=>
      lfsr == run_on_lfsr && correction == run_on_correction);

endmodule

bind mh_slice_pilot mh_slice_pilot_checker u_slice_pilot_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .check            (check),
    .sync_now         (sync_now),
    .paused_matches   (paused_matches),
    .run_on_matches   (run_on_matches),
    .paused_fill      (fill[PAUSED]),
    .run_on_fill      (fill[RUN_ON]),
    .lfsr             (lfsr),
    .run_on_lfsr      (run_on_lfsr),
    .correction       (correction),
    .run_on_correction(run_on_correction)
);
