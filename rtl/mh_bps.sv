module mh_bps
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    mh_sym_if.sink   in_if,
    mh_bps_if.source out_if
);

  logic [LAT_BPS-1:0] marker_line;

  // commit marker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_line <= '0;
    end else begin
      marker_line <= {marker_line[LAT_BPS-2:0], in_if.marker};
    end
  end

  assign out_if.marker = marker_line[LAT_BPS-1];

  // subcarrier searches, each on the valid and tag of lane 0
  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    mh_bps_sc u_sc (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (in_if.lane_valid[sc][0]),
        .in_tag     (in_if.tag[sc][0]),
        .in_word    (in_if.data[sc]),
        .out_valid  (out_if.valid[sc]),
        .out_tag    (out_if.tag[sc]),
        .out_index  (out_if.index[sc]),
        .out_quality(out_if.quality[sc])
    );
  end

endmodule
