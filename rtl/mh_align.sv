module mh_align
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic              clk,
    input logic              rst_n,
          mh_sym_if.sink     data_in_if,
          mh_bps_if.sink     bps_if,
          mh_cfg_if.sink     cfg_if,
          mh_health_if.sink  health_if,
          mh_phase_if.source phase_if,
          mh_sym_if.source   data_out_if
);

  // markers at fixed latency
  logic [LAT_ALIGN_PHASE-1:0] phase_marker_pipe;
  logic [ LAT_ALIGN_DATA-1:0] data_marker_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_marker_pipe <= '0;
      data_marker_pipe  <= '0;
    end else begin
      phase_marker_pipe <= {phase_marker_pipe[LAT_ALIGN_PHASE-2:0], bps_if.marker};
      data_marker_pipe  <= {data_marker_pipe[LAT_ALIGN_DATA-2:0], data_in_if.marker};
    end
  end

  assign phase_if.marker = phase_marker_pipe[LAT_ALIGN_PHASE-1];
  assign data_out_if.marker = data_marker_pipe[LAT_ALIGN_DATA-1];

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    mh_align_sc u_sc (
        .clk          (clk),
        .rst_n        (rst_n),
        .block_valid  (bps_if.valid[sc]),
        .block_index  (bps_if.index[sc]),
        .block_quality(bps_if.quality[sc]),
        .block_tag    (bps_if.tag[sc]),
        .block_marker (bps_if.marker),
        .skew         (cfg_if.sc[sc].skew),
        .offset       (health_if.offset[sc]),
        .in_valid     (data_in_if.lane_valid[sc]),
        .in_pilot     (data_in_if.pilot[sc]),
        .in_tag       (data_in_if.tag[sc]),
        .in_data      (data_in_if.data[sc]),
        .phase_valid  (phase_if.lane_valid[sc]),
        .phase        (phase_if.phase[sc]),
        .phase_quality(phase_if.quality[sc]),
        .phase_tag    (phase_if.tag[sc]),
        .phase_pilot  (phase_if.pilot[sc]),
        .phase_restart(phase_if.restart[sc]),
        .out_valid    (data_out_if.lane_valid[sc]),
        .out_pilot    (data_out_if.pilot[sc]),
        .out_tag      (data_out_if.tag[sc]),
        .out_data     (data_out_if.data[sc])
    );
  end

endmodule
