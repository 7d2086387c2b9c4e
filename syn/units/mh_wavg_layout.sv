module mh_wavg_layout
  import mh_pkg::*;
#(
    parameter int NUM_SC = 2
) (
    input logic clk,
    input logic rst_n,
    input logic fo_locked,

    input logic        [NUM_SC-1:0][NUM_LANES-1:0]             in_lane_valid,
    input lane_phase_t [NUM_SC-1:0]                            in_phase,
    input logic        [NUM_SC-1:0][NUM_LANES-1:0][QUAL_W-1:0] in_quality,
    input logic        [NUM_SC-1:0][NUM_LANES-1:0][ TAG_W-1:0] in_tag,
    input logic        [NUM_SC-1:0][NUM_LANES-1:0]             in_pilot,
    input logic        [NUM_SC-1:0]                            in_restart,
    input logic                                                in_marker,

    input sc_cfg_t    [NUM_SC-1:0] cfg_sc,
    input fo_cfg_t                 cfg_fo,
    input cpr_cfg_t                cfg_cpr,
    input adapt_cfg_t              cfg_adapt,
    input coef_set_t  [NUM_SC-1:0] cfg_coef,
    input logic       [NUM_SC-1:0] cfg_load,

    input logic [NUM_SC-1:0] adapt_acquiring,
    input logic [NUM_SC-1:0] adapt_restore,

    output logic        [NUM_SC-1:0][NUM_LANES-1:0]             out_lane_valid,
    output lane_phase_t [NUM_SC-1:0]                            out_phase,
    output logic        [NUM_SC-1:0][NUM_LANES-1:0][QUAL_W-1:0] out_quality,
    output logic        [NUM_SC-1:0][NUM_LANES-1:0][ TAG_W-1:0] out_tag,
    output logic        [NUM_SC-1:0][NUM_LANES-1:0]             out_pilot,
    output logic        [NUM_SC-1:0]                            out_restart,
    output logic                                                out_marker,

    output logic [NUM_SC-1:0]              health_failed,
    output logic [NUM_SC-1:0][PHASE_W-1:0] health_offset,

    output logic                            status_phase_valid,
    output logic [       2:0]               status_reference_sc,
    output logic [NUM_SC-1:0]               status_failed,
    output logic [NUM_SC-1:0][   SNR_W-1:0] status_snr,
    output logic [NUM_SC-1:0][WEIGHT_W-1:0] status_weight,
    output logic [NUM_SC-1:0][ PHASE_W-1:0] status_offset
);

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

  assign in_bus.lane_valid = in_lane_valid;
  assign in_bus.phase = in_phase;
  assign in_bus.quality = in_quality;
  assign in_bus.tag = in_tag;
  assign in_bus.pilot = in_pilot;
  assign in_bus.restart = in_restart;
  assign in_bus.marker = in_marker;

  assign cfg_bus.sc = cfg_sc;
  assign cfg_bus.fo = cfg_fo;
  assign cfg_bus.cpr = cfg_cpr;
  assign cfg_bus.adapt = cfg_adapt;
  assign cfg_bus.coef = cfg_coef;
  assign cfg_bus.load = cfg_load;

  assign adapt_bus.acquiring = adapt_acquiring;
  assign adapt_bus.restore = adapt_restore;

  assign out_lane_valid = out_bus.lane_valid;
  assign out_phase = out_bus.phase;
  assign out_quality = out_bus.quality;
  assign out_tag = out_bus.tag;
  assign out_pilot = out_bus.pilot;
  assign out_restart = out_bus.restart;
  assign out_marker = out_bus.marker;

  assign health_failed = health_bus.failed;
  assign health_offset = health_bus.offset;

  assign status_phase_valid = status_bus.phase_valid;
  assign status_reference_sc = status_bus.reference_sc;
  assign status_failed = status_bus.failed;
  assign status_snr = status_bus.snr;
  assign status_weight = status_bus.weight;
  assign status_offset = status_bus.offset;

endmodule
