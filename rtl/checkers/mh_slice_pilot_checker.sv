module mh_slice_pilot_checker
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    check,
    input logic                    sync_now,
    input logic                    in_sync,
    input logic                    after_gap,
    input logic                    paused_matches,
    input logic                    run_on_matches,
    input logic [PILOT_FILL_W-1:0] paused_fill,
    input logic [PILOT_FILL_W-1:0] run_on_fill,
    input logic [      LFSR_W-1:0] lfsr,
    input logic [      LFSR_W-1:0] run_on_lfsr,
    input logic [  QUADRANT_W-1:0] correction,
    input logic [  QUADRANT_W-1:0] paused_correction,
    input logic [  QUADRANT_W-1:0] run_on_correction,
    input logic                    run_on_in_force,
    input logic                    pending_slip
);

  // the run-on bank refills on its own, so it can never be ahead of the paused bank
  a_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n) paused_fill >= run_on_fill);

  // a pilot that confirms one candidate alone, other than the first after a gap, leaves a single sequence
  a_candidates_join :
  assert property (@(posedge clk) disable iff (!rst_n)
      check && sync_now && !after_gap && paused_matches != run_on_matches |=>
      lfsr == run_on_lfsr && paused_correction == run_on_correction &&
      !run_on_in_force && !pending_slip);

  // the first pilot after a gap keeps both candidates
  a_first_keeps_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      check && sync_now && after_gap && lfsr != run_on_lfsr |=> lfsr != run_on_lfsr);

  // in sync the correction in force is the selected candidate's
  a_correction_in_force :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_sync |-> correction == (run_on_in_force ? run_on_correction : paused_correction));

endmodule

bind mh_slice_pilot mh_slice_pilot_checker u_slice_pilot_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .check            (check),
    .sync_now         (sync_now),
    .in_sync          (in_sync),
    .after_gap        (after_gap),
    .paused_matches   (paused_matches),
    .run_on_matches   (run_on_matches),
    .paused_fill      (fill[PAUSED]),
    .run_on_fill      (fill[RUN_ON]),
    .lfsr             (lfsr),
    .run_on_lfsr      (run_on_lfsr),
    .correction       (correction),
    .paused_correction(paused_correction),
    .run_on_correction(run_on_correction),
    .run_on_in_force  (run_on_in_force),
    .pending_slip     (pending_slip)
);
