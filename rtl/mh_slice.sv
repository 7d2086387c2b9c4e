module mh_slice
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    mh_sym_if.sink     data_if,
    mh_phase_if.sink   phase_if,
    mh_cfg_if.sink     cfg_if,
    mh_status_if.slice status_if,

    input logic [NUM_SC-1:0] pilot_qualified,

    output logic [NUM_SC-1:0][NUM_LANES-1:0] out_valid,
    output logic [NUM_SC-1:0][NUM_LANES-1:0] out_pilot,
    output logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_i,
    output logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_q,
    output logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][HARD_W-1:0] out_hard
);

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    mh_slice_sc u_sc (
        .clk            (clk),
        .rst_n          (rst_n),
        .marker         (data_if.marker),
        .enable         (cfg_if.sc[sc].enable),
        .soft_scale     (cfg_if.sc[sc].soft_scale),
        .sync_count     (cfg_if.cpr.sync_count),
        .loss_count     (cfg_if.cpr.loss_count),
        .data_valid     (data_if.lane_valid[sc]),
        .data_pilot     (data_if.pilot[sc]),
        .data_tag       (data_if.tag[sc]),
        .data           (data_if.data[sc]),
        .phase_valid    (phase_if.lane_valid[sc]),
        .phase          (phase_if.phase[sc]),
        .phase_tag      (phase_if.tag[sc]),
        .phase_restart  (phase_if.restart[sc]),
        .phase_qualified(pilot_qualified[sc]),
        .out_valid      (out_valid[sc]),
        .out_pilot      (out_pilot[sc]),
        .out_i          (out_i[sc]),
        .out_q          (out_q[sc]),
        .out_hard       (out_hard[sc]),
        .pilot_sync     (status_if.pilot_sync[sc]),
        .slip           (status_if.slip[sc])
    );
  end

endmodule
