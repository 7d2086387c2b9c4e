module mh_fo_checker
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SC-1:0][NUM_LANES-1:0] in_valid,
    input logic [NUM_SC-1:0][NUM_LANES-1:0] in_pilot,
    input logic [NUM_SC-1:0][NUM_LANES-1:0][TAG_W-1:0] in_tag,
    input logic in_marker,
    input logic [NUM_SC-1:0][NUM_LANES-1:0] out_valid,
    input logic [NUM_SC-1:0][NUM_LANES-1:0] out_pilot,
    input logic [NUM_SC-1:0][NUM_LANES-1:0][TAG_W-1:0] out_tag,
    input logic out_marker,
    input logic nco_locked,
    input logic signed [FREQ_W-1:0] nco_freq,
    input logic status_locked,
    input logic signed [FREQ_W-1:0] status_freq,
    input logic loop_update,
    input logic loop_in_band,
    input logic loop_out_reach,
    input logic [LOCK_COUNT_W-1:0] loop_in_count,
    input logic [GAIN_W-1:0] loop_gear,
    input logic loop_locked,
    input logic loop_below_trk,
    input logic signed [ANGLE_W-1:0] loop_angle,
    input logic signed [ANGLE_W+13:0] loop_f_step
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // clocks since the end of the last rst_n, up to the pipe depth
  int unsigned run_length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_length <= 0;
    end else if (run_length != LAT_FO) begin
      run_length <= run_length + 1;
    end
  end

  // lanes of a word share its valid before mh_align
  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    a_word_valid :
    assert property (in_valid[sc] == '0 || in_valid[sc] == '1);
  end

  // side information travels with the word
  a_marker :
  assert property (run_length == LAT_FO |-> out_marker == $past(in_marker, LAT_FO));
  a_valid :
  assert property (run_length == LAT_FO |-> out_valid == $past(in_valid, LAT_FO));
  a_pilot :
  assert property (run_length == LAT_FO |-> out_pilot == $past(in_pilot, LAT_FO));
  a_tag :
  assert property (run_length == LAT_FO |-> out_tag == $past(in_tag, LAT_FO));

  // status and the NCO view report the same loop registers
  a_mirror_lock :
  assert property (nco_locked == status_locked);
  a_mirror_freq :
  assert property (nco_freq == status_freq);

  // the loop state moves only on words with an included term
  a_freq_hold :
  assert property (!loop_update |=> $stable(status_freq));
  a_lock_rise :
  assert property ($rose(status_locked) |-> $past(loop_in_band));
  a_lock_fall :
  assert property ($fell(status_locked) && $past(rst_n) |-> !$past(loop_in_band));

  // a word without terms keeps the in-band count until the out-of-band count reaches its limit
  a_empty_hold :
  assert property (!loop_update && !loop_out_reach |=> $stable(loop_in_count));
  a_empty_clear :
  assert property (!loop_in_band && loop_out_reach |=> loop_in_count == '0);
  a_out_clear :
  assert property (loop_update && !loop_in_band |=> loop_in_count == '0);

  // in lock the gear only steps up by one, after an included word
  logic [GAIN_W-1:0] gear_before;
  logic locked_before;
  logic update_before;

  always_ff @(posedge clk) begin
    gear_before   <= loop_gear;
    locked_before <= status_locked;
    update_before <= loop_update;
  end

  a_gear_step :
  assert property (status_locked && locked_before && loop_gear != gear_before |->
      loop_gear == gear_before + 1'b1 && update_before);

  // below the tracking gain a locked word steps by the gear that the previous update left
  localparam int STEP_W = ANGLE_W + 14;

  a_gear_shift :
  assert property (loop_update && loop_locked && loop_below_trk |->
      loop_f_step == (STEP_W'(loop_angle) <<< 14) >>> loop_gear);

endmodule

bind mh_fo mh_fo_checker #(
    .NUM_SC(NUM_SC)
) u_mh_fo_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_if.lane_valid),
    .in_pilot      (in_if.pilot),
    .in_tag        (in_if.tag),
    .in_marker     (in_if.marker),
    .out_valid     (out_if.lane_valid),
    .out_pilot     (out_if.pilot),
    .out_tag       (out_if.tag),
    .out_marker    (out_if.marker),
    .nco_locked    (nco_if.locked),
    .nco_freq      (nco_if.freq),
    .status_locked (status_if.fo_locked),
    .status_freq   (status_if.fo_freq),
    .loop_update   (u_loop.contribute),
    .loop_in_band  (u_loop.in_band),
    .loop_out_reach(u_loop.out_reach),
    .loop_in_count (u_loop.in_count),
    .loop_gear     (u_loop.gear),
    .loop_locked   (u_loop.locked),
    .loop_below_trk(u_loop.below_trk),
    .loop_angle    (u_loop.angle),
    .loop_f_step   (u_loop.f_step)
);
