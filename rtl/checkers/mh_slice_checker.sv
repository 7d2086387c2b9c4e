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

    input logic [NUM_LANES-1:0] out_valid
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
    .out_valid           (out_valid)
);
