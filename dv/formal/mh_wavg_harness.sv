module mh_wavg_harness
  import mh_pkg::*;
#(
    parameter int NUM_SC = 2
) (
    input logic clk,
    input logic fo_locked,

    input logic        [NUM_SC-1:0][NUM_LANES-1:0]             lane_valid,
    input lane_phase_t [NUM_SC-1:0]                            phase,
    input logic        [NUM_SC-1:0][NUM_LANES-1:0][QUAL_W-1:0] quality,
    input logic        [NUM_SC-1:0][NUM_LANES-1:0]             pilot,
    input logic        [NUM_SC-1:0]                            restart,
    input logic                                                marker,
    input sc_cfg_t     [NUM_SC-1:0]                            cfg_sc,
    input cpr_cfg_t                                            cfg_cpr,
    input logic        [NUM_SC-1:0]                            acquiring,
    input logic        [NUM_SC-1:0]                            restore
);

  logic started = 1'b0;
  logic rst_n;

  // first clock is the reset clock
  assign rst_n = started;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  mh_phase_if #(.NUM_SC(NUM_SC)) in_bus ();
  mh_cfg_if #(.NUM_SC(NUM_SC)) cfg_bus ();
  mh_adapt_if #(.NUM_SC(NUM_SC)) adapt_bus ();
  mh_phase_if #(.NUM_SC(NUM_SC)) out_bus ();
  mh_health_if #(.NUM_SC(NUM_SC)) health_bus ();
  mh_status_if #(.NUM_SC(NUM_SC)) status_bus ();

  // Every field that mh_wavg reads comes from a port of the harness. Left undriven, some reads of
  // one interface field became separate free values and others constants, which hid the commit.
  assign in_bus.lane_valid = lane_valid;
  assign in_bus.phase = phase;
  assign in_bus.quality = quality;
  assign in_bus.tag = '0;
  assign in_bus.pilot = pilot;
  assign in_bus.restart = restart;
  assign in_bus.marker = marker;
  assign cfg_bus.sc = cfg_sc;
  assign cfg_bus.cpr = cfg_cpr;
  assign adapt_bus.acquiring = acquiring;
  assign adapt_bus.restore = restore;

  mh_wavg #(
      .NUM_SC(NUM_SC)
  ) u_wavg (
      .clk      (clk),
      .rst_n    (rst_n),
      .fo_locked(fo_locked),
      .in_if    (in_bus),
      .cfg_if   (cfg_bus),
      .adapt_if (adapt_bus),
      .out_if   (out_bus),
      .health_if(health_bus),
      .status_if(status_bus)
  );

endmodule
