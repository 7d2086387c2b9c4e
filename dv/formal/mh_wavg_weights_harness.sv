module mh_wavg_weights_harness
  import mh_pkg::*;
#(
    parameter int NUM_SC = 2,
    parameter logic [NUM_SC-1:0][VAR_W-1:0] VARIANCE = {17'd54321, 17'd12345}
) (
    input logic clk,
    input logic boundary,

    input logic [NUM_SC-1:0] has_blocks,
    input logic [NUM_SC-1:0] active,
    input logic [ REF_W-1:0] reference
);

  localparam int JOB_CLOCKS = 33;

  // Pin the variances because the solver does not finish the reciprocal
  // arithmetic with free ones. Boundaries, flags and the reference stay free.
  logic [NUM_SC-1:0][VAR_W-1:0] variance;
  assign variance = VARIANCE;

  logic                                  started = 1'b0;
  logic                                  rst_n;
  logic [JOB_CLOCKS:1]                   since_boundary;
  logic [         5:0]                   spacing;
  logic [  NUM_SC-1:0][WEIGHT_USE_W-1:0] weight;
  logic                                  weights_zero;
  logic [  NUM_SC-1:0][       SNR_W-1:0] snr;

  // first clock is the reset clock
  assign rst_n = started;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // boundaries at least 16 clocks apart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_boundary <= '0;
      spacing <= 6'd16;
    end else begin
      since_boundary <= {since_boundary[JOB_CLOCKS-1:1], boundary};
      spacing <= boundary ? 6'd1 : (spacing == 6'd63 ? spacing : spacing + 6'd1);
    end
  end

  logic [NUM_SC-1:0] active_last;

  always_ff @(posedge clk) begin
    active_last <= active;
  end

  // The active flags hold from clock B + 8 to the end of the job, as the
  // health decision leaves them. The reference register never holds a
  // subcarrier at or above NUM_SC.
  always_comb begin
    assume (!boundary || (rst_n && spacing >= 6'd16));
    assume (reference < REF_W'(NUM_SC));
    assume (!rst_n || since_boundary[JOB_CLOCKS:8] == '0 || active == active_last);
  end

  mh_wavg_weights #(
      .NUM_SC(NUM_SC)
  ) u_weights (
      .clk           (clk),
      .rst_n         (rst_n),
      .since_boundary(since_boundary),
      .variance      (variance),
      .has_blocks    (has_blocks),
      .active        (active),
      .reference     (reference),
      .weight        (weight),
      .weights_zero  (weights_zero),
      .snr           (snr)
  );

endmodule
