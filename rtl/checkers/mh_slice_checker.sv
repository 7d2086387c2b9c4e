module mh_slice_checker
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 marker,
    input logic                 enable,
    input logic [NUM_LANES-1:0] data_valid,

    input logic [NUM_LANES-1:0]            multiply_valid,
    input logic [NUM_LANES-1:0][TAG_W-1:0] multiply_data_tag,
    input logic [NUM_LANES-1:0]            multiply_phase_valid,
    input logic [NUM_LANES-1:0][TAG_W-1:0] multiply_phase_tag,

    input logic [NUM_LANES-1:0] out_valid,

    input logic                               check,
    input logic                               pilot,
    input logic                               qualified,
    input logic [NUM_POL-1:0][QUADRANT_W-1:0] correction,
    input logic [NUM_POL-1:0][QUADRANT_W-1:0] next_correction,
    input logic [NUM_POL-1:0]                 declared,
    input logic [NUM_POL-1:0]                 pilot_sync,
    input logic [NUM_POL-1:0]                 pol_slip,
    input logic                               slip
);

  localparam int OUT_DELAY = LAT_SLICE + LAT_BALANCE;

  // every phasor must derotate the data of its own word, tags differ between neighbouring words
  logic [NUM_LANES-1:0] phase_matches;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      phase_matches[lane] = multiply_phase_valid[lane] && multiply_phase_tag[lane] == multiply_data_tag[lane];
    end
  end

  a_phase_meets_data :
  assert property (@(posedge clk) disable iff (!rst_n) (multiply_valid & ~phase_matches) == '0);

  // enable in force for the word at the output, switched by the marker of that word
  logic [OUT_DELAY-1:0] marker_pipe;
  logic [OUT_DELAY-1:0][NUM_LANES-1:0] valid_pipe;
  logic enable_held;
  logic enable_in_force;

  assign enable_in_force = marker_pipe[OUT_DELAY-1] ? enable : enable_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_pipe <= '0;
      valid_pipe  <= '0;
      enable_held <= 1'b0;
    end else begin
      marker_pipe <= {marker_pipe[OUT_DELAY-2:0], marker};
      valid_pipe  <= {valid_pipe[OUT_DELAY-2:0], data_valid};
      enable_held <= enable_in_force;
    end
  end

  a_enabled_only :
  assert property (@(posedge clk) disable iff (!rst_n) enable_in_force || out_valid == '0);

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == (valid_pipe[OUT_DELAY-1] & {NUM_LANES{enable_in_force}}));

  // corrections move only at a checked pilot, and a slip always moves one
  logic [NUM_POL-1:0] changing;
  logic changed;

  assign changing = {
    correction[POL_Y] != next_correction[POL_Y], correction[POL_X] != next_correction[POL_X]
  };

  always_ff @(posedge clk) begin
    if (!rst_n) changed <= 1'b0;
    else changed <= |changing;
  end

  a_correction_at_pilot :
  assert property (@(posedge clk) disable iff (!rst_n) check || changing == '0);

  a_slip_moves_correction :
  assert property (@(posedge clk) disable iff (!rst_n) (pol_slip & ~changing) == '0);

  a_slip_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n) (pol_slip & ~pilot_sync) == '0);

  a_slip_pulse_with_change :
  assert property (@(posedge clk) disable iff (!rst_n) !slip || changed);

  // a sync is reported only once declared
  a_reported_declared :
  assert property (@(posedge clk) disable iff (!rst_n) (pilot_sync & ~declared) == '0);

  // out of sync, the correction moves only where sync is declared
  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
    a_acquired_on_change :
    assert property (@(posedge clk) disable iff (!rst_n)
        !declared[pol] && changing[pol] |=> declared[pol]);

    // out of sync, a pilot without signal neither declares sync nor moves the correction
    a_unqualified_no_sync :
    assert property (@(posedge clk) disable iff (!rst_n)
        !declared[pol] && pilot && !qualified |-> !changing[pol] ##1 !declared[pol]);
  end

endmodule

bind mh_slice_sc mh_slice_checker u_slice_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .marker              (marker),
    .enable              (enable),
    .data_valid          (data_valid),
    .multiply_valid      (valid_pipe[0]),
    .multiply_data_tag   (lookup_data_tag),
    .multiply_phase_valid(lookup_phase_valid),
    .multiply_phase_tag  (lookup_phase_tag),
    .out_valid           (out_valid),
    .check               (checked),
    .pilot               (|strobe_lanes),
    .qualified           (qualified_pipe[CHECK_STAGE-1]),
    .correction          (correction),
    .next_correction     (next_correction),
    .declared            (declared),
    .pilot_sync          (pilot_sync),
    .pol_slip            (pol_slip),
    .slip                (slip)
);
