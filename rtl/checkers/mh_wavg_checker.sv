module mh_wavg_checker
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic [   NUM_SC-1:0][WEIGHT_USE_W-1:0] weight_in_use,
    input logic                                   weights_zero,
    input logic [   NUM_SC-1:0][    WEIGHT_W-1:0] target,
    input logic                                   ramp_start,
    input logic                                   counting,
    input logic                                   boundary,
    input logic                                   job_capture,
    input logic [   NUM_SC-1:0]                   active,
    input logic [   NUM_SC-1:0]                   failed,
    input logic [   NUM_SC-1:0]                   settled,
    input logic [   NUM_SC-1:0]                   healthy,
    input logic [   NUM_SC-1:0][   NUM_LANES-1:0] can_anchor,
    input logic [   NUM_SC-1:0][   NUM_LANES-1:0] carries_signal,
    input logic [   NUM_SC-1:0][   NUM_LANES-1:0] could_contribute,
    input logic [NUM_LANES-1:0]                   anchor_is_subcarrier,
    input logic                                   choose,
    input logic [    REF_W-1:0]                   reference,
    input logic                                   reference_live,
    input logic                                   marker,
    input logic [   NUM_SC-1:0]                   skew_changes,
    input logic [   NUM_SC-1:0]                   commit_enable,
    input logic [   NUM_SC-1:0]                   live,
    input logic                                   mass_now
);

  localparam int SUM_W = WEIGHT_USE_W + $clog2(NUM_SC_MAX) + 1;
  localparam int GAP_W = 8;
  localparam int MAX_INTERVAL = 2 * WINDOW_WORDS - 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [SUM_W-1:0] weight_sum;
  logic [SUM_W-1:0] target_sum;

  always_comb begin
    weight_sum = '0;
    target_sum = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      weight_sum += SUM_W'(weight_in_use[sc]);
      target_sum += SUM_W'(target[sc]);
    end
  end

  // the weights in use sum to exactly one, ramp steps included, or are all zero
  a_weight_sum :
  assert property (weights_zero ? weight_in_use == '0 : weight_sum == SUM_W'(WEIGHT_USE_ONE));

  // a new vector sums to exactly one, or is all zero when no subcarrier was active
  a_target_sum :
  assert property (ramp_start |-> target_sum == '0 || target_sum == SUM_W'(1 << WEIGHT_FRAC));

  // a subcarrier that was not active at a boundary gets no weight in its vector
  logic [NUM_SC-1:0] job_active;

  always_ff @(posedge clk) begin
    if (job_capture) job_active <= active;
  end

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_target
    a_inactive_target :
    assert property (ramp_start && !job_active[sc] |-> target[sc] == '0);
  end

  // every ramp ends exactly on its vector, so an inactive subcarrier then has no weight
  logic [RAMP_STEPS-1:0] ramp_pipe;
  logic [NUM_SC-1:0][WEIGHT_W-1:0] ramp_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ramp_pipe <= '0;
    end else begin
      ramp_pipe <= {ramp_pipe[RAMP_STEPS-2:0], ramp_start};
    end
    if (ramp_start) ramp_target <= target;
  end

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_ramp
    a_ramp_end :
    assert property (ramp_pipe[RAMP_STEPS-1] |->
        weight_in_use[sc] == {ramp_target[sc], RAMP_FRAC'(0)});
  end

  // intervals are 16 words, or up to 31 when stretched, and never shorter
  logic [GAP_W-1:0] since_last;
  logic boundary_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_last <= '0;
      boundary_seen <= 1'b0;
    end else begin
      if (boundary) begin
        since_last <= GAP_W'(1);
        boundary_seen <= 1'b1;
      end else if (since_last != '1) begin
        since_last <= since_last + 1'b1;
      end
    end
  end

  a_boundary_counting :
  assert property (boundary |-> counting);
  a_interval_min :
  assert property (boundary && boundary_seen |-> since_last >= GAP_W'(WINDOW_WORDS));
  a_interval_max :
  assert property (counting && boundary_seen |-> since_last <= GAP_W'(MAX_INTERVAL));

  // a live reference is never failed, except in the clock between a decision and the new choice
  logic [NUM_SC_MAX-1:0] failed_any;

  assign failed_any = NUM_SC_MAX'(failed);

  a_reference_not_failed :
  assert property (reference_live && !choose |-> !failed_any[reference]);

  // a fresh subcarrier becomes the reference only when no subcarrier is settled
  logic [NUM_SC_MAX-1:0] settled_any;

  assign settled_any = NUM_SC_MAX'(settled);

  a_reference_settled :
  assert property (choose && settled != '0 |=> settled_any[reference]);

  logic [NUM_SC_MAX-1:0] healthy_any;

  assign healthy_any = NUM_SC_MAX'(healthy);

  // a restoring subcarrier becomes the reference only when none is healthy, or stays it while live
  logic [NUM_SC_MAX-1:0] live_any;
  logic kept;

  assign live_any = NUM_SC_MAX'(live);
  assign kept = reference_live && live_any[reference];

  a_reference_healthy :
  assert property (choose && healthy != '0 && !kept |=> healthy_any[reference]);

  a_reference_kept :
  assert property (choose && settled == '0 && kept |=> $stable(reference) && reference_live);

  // psi anchors a lane only when no subcarrier can anchor it and, unless some subcarrier could
  // contribute, none carries signal in it
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic lane_capable;
    logic lane_signal;
    logic lane_open;

    always_comb begin
      lane_capable = 1'b0;
      lane_signal = 1'b0;
      lane_open = 1'b0;
      for (int sc = 0; sc < NUM_SC; sc++) begin
        lane_capable |= can_anchor[sc][lane];
        lane_signal |= carries_signal[sc][lane];
        lane_open |= could_contribute[sc][lane];
      end
    end

    a_anchor_not_psi :
    assert property (lane_capable || (lane_signal && !lane_open) |-> anchor_is_subcarrier[lane]);

    a_anchor_has_signal :
    assert property (anchor_is_subcarrier[lane] |-> lane_signal);
  end

  // a subcarrier that is not live never stops a mass skew change, whatever its weight
  logic [NUM_SC-1:0] keepers;
  logic [NUM_SC_MAX-1:0] skew_changes_any;

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      keepers[sc] = weight_in_use[sc] != '0 && !skew_changes[sc] && commit_enable[sc]
          && reference != REF_W'(sc);
    end
  end

  assign skew_changes_any = NUM_SC_MAX'(skew_changes);

  a_mass_ignores_dead :
  assert property (marker && reference_live && skew_changes_any[reference] && (keepers & live) == '0
      |-> mass_now);

endmodule

bind mh_wavg mh_wavg_checker #(
    .NUM_SC(NUM_SC)
) u_mh_wavg_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .weight_in_use       (weight_in_use),
    .weights_zero        (weights_zero),
    .target              (u_weights.target[NUM_SC-1:0]),
    .ramp_start          (since_boundary[33]),
    .counting            (counting),
    .boundary            (boundary),
    .job_capture         (since_boundary[17]),
    .active              (active),
    .failed              (failed),
    .settled             (settled),
    .healthy             (healthy),
    .can_anchor          (can_anchor),
    .carries_signal      (carries_signal),
    .could_contribute    (could_contribute),
    .anchor_is_subcarrier(anchor_is_subcarrier),
    .choose              (since_boundary[4]),
    .reference           (reference),
    .reference_live      (reference_live),
    .marker              (in_if.marker),
    .skew_changes        (skew_changes),
    .commit_enable       (committed.enable),
    .live                (live),
    .mass_now            (mass_now)
);
