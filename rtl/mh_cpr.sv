module mh_cpr
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic [NUM_SC-1:0] in_valid,
    input logic [NUM_SC-1:0][NUM_LANES-1:0] in_pilot,
    input logic [NUM_SC-1:0][NUM_POL-1:0][SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] in_i,
    input logic [NUM_SC-1:0][NUM_POL-1:0][SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] in_q,

    output logic [NUM_SC-1:0][NUM_LANES-1:0] out_valid,
    output logic [NUM_SC-1:0][NUM_LANES-1:0] out_pilot,
    output logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_i,
    output logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_q,
    output logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][HARD_W-1:0] out_hard,

    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  mh_sample_if #(.NUM_SC(NUM_SC)) sample_bus ();
  mh_sym_if #(.NUM_SC(NUM_SC)) y_bus ();
  mh_sym_if #(.NUM_SC(NUM_SC)) z_bus ();
  mh_sym_if #(.NUM_SC(NUM_SC)) data_bus ();
  mh_coef_if #(.NUM_SC(NUM_SC)) coef_bus ();
  mh_nco_if nco_bus ();
  mh_bps_if #(.NUM_SC(NUM_SC)) bps_bus ();
  mh_phase_if #(.NUM_SC(NUM_SC)) align_phase_bus ();
  mh_phase_if #(.NUM_SC(NUM_SC)) slice_phase_bus ();
  mh_health_if #(.NUM_SC(NUM_SC)) health_bus ();
  mh_cfg_if #(.NUM_SC(NUM_SC)) cfg_bus ();
  mh_status_if #(.NUM_SC(NUM_SC)) status_bus ();
  mh_adapt_if #(.NUM_SC(NUM_SC)) adapt_state_bus ();

  logic commit_marker;
  logic [NUM_SC-1:0] pilot_qualified;

  // input words
  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      sample_bus.valid[sc] = in_valid[sc];
      sample_bus.pilot[sc] = in_pilot[sc];
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int position = 0; position < SAMPLES_PER_WORD; position++) begin
          sample_bus.samples[sc][pol][position].re = in_i[sc][pol][position];
          sample_bus.samples[sc][pol][position].im = in_q[sc][pol][position];
        end
      end
    end
  end

  assign sample_bus.marker = commit_marker;

  // equalizer and its coefficients
  mh_eq_adapt #(
      .NUM_SC(NUM_SC)
  ) u_eq_adapt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_if    (sample_bus),
      .y_if     (y_bus),
      .z_if     (z_bus),
      .nco_if   (nco_bus),
      .bps_if   (bps_bus),
      .health_if(health_bus),
      .cfg_if   (cfg_bus),
      .coef_if  (coef_bus),
      .status_if(status_bus),
      .adapt_if (adapt_state_bus)
  );

  mh_eq #(
      .NUM_SC(NUM_SC)
  ) u_eq (
      .clk    (clk),
      .rst_n  (rst_n),
      .in_if  (sample_bus),
      .coef_if(coef_bus),
      .out_if (y_bus)
  );

  // joint frequency loop
  mh_fo #(
      .NUM_SC(NUM_SC)
  ) u_fo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_if    (y_bus),
      .cfg_if   (cfg_bus),
      .health_if(health_bus),
      .out_if   (z_bus),
      .nco_if   (nco_bus),
      .status_if(status_bus)
  );

  // phase search
  mh_bps #(
      .NUM_SC(NUM_SC)
  ) u_bps (
      .clk   (clk),
      .rst_n (rst_n),
      .in_if (z_bus),
      .out_if(bps_bus)
  );

  // unwrap and skew
  mh_align #(
      .NUM_SC(NUM_SC)
  ) u_align (
      .clk        (clk),
      .rst_n      (rst_n),
      .data_in_if (z_bus),
      .bps_if     (bps_bus),
      .cfg_if     (cfg_bus),
      .health_if  (health_bus),
      .phase_if   (align_phase_bus),
      .data_out_if(data_bus)
  );

  // weighted average, health, reference and offsets
  mh_wavg #(
      .NUM_SC(NUM_SC)
  ) u_wavg (
      .clk            (clk),
      .rst_n          (rst_n),
      .fo_locked      (status_bus.fo_locked),
      .pilot_qualified(pilot_qualified),
      .in_if          (align_phase_bus),
      .cfg_if         (cfg_bus),
      .adapt_if       (adapt_state_bus),
      .out_if         (slice_phase_bus),
      .health_if      (health_bus),
      .status_if      (status_bus)
  );

  // derotation, decisions and output balance
  mh_slice #(
      .NUM_SC(NUM_SC)
  ) u_slice (
      .clk            (clk),
      .rst_n          (rst_n),
      .data_if        (data_bus),
      .phase_if       (slice_phase_bus),
      .cfg_if         (cfg_bus),
      .status_if      (status_bus),
      .pilot_qualified(pilot_qualified),
      .out_valid      (out_valid),
      .out_pilot      (out_pilot),
      .out_i          (out_i),
      .out_q          (out_q),
      .out_hard       (out_hard)
  );

  // registers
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
      .marker   (commit_marker)
  );

endmodule
