module mh_csr_layout
  import mh_pkg::*;
#(
    parameter int NUM_SC = 1
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output sc_cfg_t    [NUM_SC-1:0] cfg_sc,
    output fo_cfg_t                 cfg_fo,
    output cpr_cfg_t                cfg_cpr,
    output adapt_cfg_t              cfg_adapt,
    output coef_set_t  [NUM_SC-1:0] cfg_coef,
    output logic       [NUM_SC-1:0] cfg_load,

    input logic                                   status_fo_locked,
    input logic signed [FREQ_W-1:0]               status_fo_freq,
    input logic                                   status_phase_valid,
    input logic        [       2:0]               status_reference_sc,
    input logic        [NUM_SC-1:0][  MODE_W-1:0] status_mode,
    input logic        [NUM_SC-1:0]               status_acquiring,
    input logic        [NUM_SC-1:0]               status_tracking,
    input logic        [NUM_SC-1:0]               status_failed,
    input logic        [NUM_SC-1:0][ NUM_POL-1:0] status_pilot_sync,
    input logic        [NUM_SC-1:0][   SNR_W-1:0] status_snr,
    input logic        [NUM_SC-1:0][WEIGHT_W-1:0] status_weight,
    input logic        [NUM_SC-1:0][ PHASE_W-1:0] status_offset,
    input logic        [NUM_SC-1:0]               status_slip,
    input logic        [NUM_SC-1:0]               status_reseed,
    input coef_set_t   [NUM_SC-1:0]               status_coef,

    output logic marker
);

  mh_cfg_if #(.NUM_SC(NUM_SC)) cfg_bus ();
  mh_status_if #(.NUM_SC(NUM_SC)) status_bus ();

  mh_csr #(
      .NUM_SC(NUM_SC)
  ) u_csr (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .cfg_if   (cfg_bus),
      .status_if(status_bus),
      .marker   (marker)
  );

  assign cfg_sc = cfg_bus.sc;
  assign cfg_fo = cfg_bus.fo;
  assign cfg_cpr = cfg_bus.cpr;
  assign cfg_adapt = cfg_bus.adapt;
  assign cfg_coef = cfg_bus.coef;
  assign cfg_load = cfg_bus.load;

  assign status_bus.fo_locked = status_fo_locked;
  assign status_bus.fo_freq = status_fo_freq;
  assign status_bus.phase_valid = status_phase_valid;
  assign status_bus.reference_sc = status_reference_sc;
  assign status_bus.mode = status_mode;
  assign status_bus.acquiring = status_acquiring;
  assign status_bus.tracking = status_tracking;
  assign status_bus.failed = status_failed;
  assign status_bus.pilot_sync = status_pilot_sync;
  assign status_bus.snr = status_snr;
  assign status_bus.weight = status_weight;
  assign status_bus.offset = status_offset;
  assign status_bus.slip = status_slip;
  assign status_bus.reseed = status_reseed;
  assign status_bus.coef = status_coef;

endmodule
