module mh_wavg_harness
  import mh_pkg::*;
#(
    parameter int NUM_SC = 2
) (
    input logic clk,
    input logic fo_locked
);

  logic started = 1'b0;
  logic rst_n;

  // first clock is the reset clock
  assign rst_n = started;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // the sink sides stay undriven and become free inputs
  mh_phase_if #(.NUM_SC(NUM_SC)) in_bus ();
  mh_cfg_if #(.NUM_SC(NUM_SC)) cfg_bus ();
  mh_adapt_if #(.NUM_SC(NUM_SC)) adapt_bus ();
  mh_phase_if #(.NUM_SC(NUM_SC)) out_bus ();
  mh_health_if #(.NUM_SC(NUM_SC)) health_bus ();
  mh_status_if #(.NUM_SC(NUM_SC)) status_bus ();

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
