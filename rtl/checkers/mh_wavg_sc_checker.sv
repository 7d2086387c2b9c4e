module mh_wavg_sc_checker
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                  decide,
    input logic                                  pending,
    input logic                                  waiting,
    input logic                                  request,
    input logic [RESTORE_WAIT_W-1:0]             request_wait,
    input logic [RESTORE_WAIT_W-1:0]             wait_left,
    input logic                                  high_run,
    input logic [HEALTH_COUNT_W-1:0]             fail_run,
    input logic                                  late_noise,
    input logic                                  failed,
    input logic                                  restoring,
    input logic                                  excluded,
    input logic                                  noisy,
    input logic [     NUM_LANES-1:0]             can_anchor,
    input logic [     NUM_LANES-1:0]             carries_signal,
    input logic [     NUM_LANES-1:0]             could_contribute,
    input logic [               1:0]             settle,
    input logic [     NUM_LANES-1:0]             contributes,
    input logic [               1:0]             settle_before,
    input logic                                  active,
    input logic                                  update_offset,
    input logic [       PHASE_W-1:0]             offset,
    input logic [       PHASE_W-1:0]             mean_step,
    input logic                                  settling,
    input logic                                  bad,
    input logic                                  is_reference,
    input logic                                  tracking,
    input logic [     NUM_LANES-1:0][QUAL_W-1:0] in_quality,
    input logic                                  threshold_new,
    input logic [              15:0]             anchor_quality_new,
    input logic [              15:0]             anchor_quality_held
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // a request is kept until its wait has ended, and keeps the subcarrier restoring meanwhile
  a_request_waits :
  assert property (decide && pending && waiting |=> pending);

  a_request_restores :
  assert property (decide && pending && !failed |=> restoring);

  // a new request survives the decision's clear and never shortens the wait
  a_request_kept :
  assert property (request |=> pending && wait_left >= $past(request_wait));

  // only a high interval that counted as a failure holds anchoring back
  a_high_needs_failure :
  assert property (high_run |-> fail_run != '0);

  // noise after the window's end outlives the decision on that window
  a_late_noise_kept :
  assert property (noisy && late_noise |=> noisy);

  // an excluded or noisy subcarrier, or a block above the variance threshold, never anchors
  a_excluded_no_anchor :
  assert property (excluded |-> can_anchor == '0);

  a_noisy_no_anchor :
  assert property (noisy |-> can_anchor == '0);

  // the last-resort anchor takes a noise-free lane in any state, so it covers every ordinary anchor
  a_noisy_no_signal :
  assert property (noisy |-> carries_signal == '0);

  a_anchor_carries_signal :
  assert property ((can_anchor & ~carries_signal) == '0);

  a_contribution_carries_signal :
  assert property ((could_contribute & ~carries_signal) == '0);

  // a fresh offset is never weighted nor averaged, nor moved by the mixed interval after it
  a_fresh_no_contribution :
  assert property (settle != '0 |=> contributes == '0);

  a_fresh_inactive :
  assert property (settle != '0 |-> !active);

  a_settle_range :
  assert property (settle <= 2'd2);

  a_mixed_interval_holds :
  assert property (update_offset && settle_before == 2'd2 |=> $stable(offset));

  // the exclusion after a decision comes only with a full move of the offset
  a_exclusion_moves_offset :
  assert property (update_offset && settling |=> offset == $past(offset + mean_step));

  a_mixed_interval_included :
  assert property (decide && settle == 2'd2 |=> !settling);

  // a fresh offset is never refined from a bad interval, and stays fresh until it is refined
  logic decided_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_bad <= 1'b0;
    end else if (decide) begin
      decided_bad <= bad;
    end
  end

  a_refine_not_bad :
  assert property (update_offset && settle_before == 2'd1 && decided_bad |=> $stable(offset));

  a_fresh_until_refined :
  assert property (decide && settle == 2'd1 && bad && !is_reference |=> settle == 2'd1 || !tracking);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_block_no_anchor :
    assert property (in_quality[lane] > QUAL_W'(threshold_new ? anchor_quality_new : anchor_quality_held) |->
        !can_anchor[lane] && !carries_signal[lane]);
  end

endmodule

bind mh_wavg_sc mh_wavg_sc_checker u_mh_wavg_sc_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .decide             (decide),
    .pending            (pending),
    .waiting            (wait_left != '0),
    .request            (request),
    .request_wait       (request_wait),
    .wait_left          (wait_left),
    .high_run           (high_run),
    .fail_run           (fail_run),
    .late_noise         (noisy_late != '0),
    .failed             (state == FAILED),
    .restoring          (state == RESTORING),
    .excluded           (excluded),
    .noisy              (noisy),
    .can_anchor         (can_anchor),
    .carries_signal     (carries_signal),
    .could_contribute   (could_contribute),
    .settle             (settle),
    .contributes        (contributes),
    .settle_before      (settle_before),
    .active             (active),
    .update_offset      (update_offset),
    .offset             (offset),
    .mean_step          (phase_t'(mean_deviation)),
    .settling           (settling),
    .bad                (bad),
    .is_reference       (is_reference),
    .tracking           (state == TRACKING),
    .in_quality         (in_quality),
    .threshold_new      (threshold_new),
    .anchor_quality_new (anchor_quality_new),
    .anchor_quality_held(anchor_quality_held)
);
