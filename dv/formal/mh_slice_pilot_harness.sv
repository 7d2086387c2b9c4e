module mh_slice_pilot_harness
  import mh_pkg::*;
(
    input logic clk,

    input logic                     check,
    input logic                     skip,
    input logic                     restart,
    input logic                     qualified,
    input logic                     sign_i,
    input logic                     sign_q,
    input logic [PILOT_COUNT_W-1:0] sync_count,
    input logic [PILOT_COUNT_W-1:0] loss_count
);

  logic started = 1'b0;
  logic rst_n;
  logic [QUADRANT_W-1:0] correction;
  logic [QUADRANT_W-1:0] next_correction;
  logic in_sync;
  logic reported;
  logic slip;

  // first clock is the reset clock
  assign rst_n = started;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  mh_slice_pilot u_pilot (
      .clk            (clk),
      .rst_n          (rst_n),
      .check          (check),
      .skip           (skip),
      .restart        (restart),
      .qualified      (qualified),
      .sign_i         (sign_i),
      .sign_q         (sign_q),
      .sync_count     (sync_count),
      .loss_count     (loss_count),
      .correction     (correction),
      .next_correction(next_correction),
      .in_sync        (in_sync),
      .reported       (reported),
      .slip           (slip)
  );

endmodule
