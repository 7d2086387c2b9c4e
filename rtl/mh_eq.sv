module mh_eq
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    mh_sample_if.sink in_if,
    mh_coef_if.sink   coef_if,
    mh_sym_if.source  out_if
);

  logic [TAG_W-1:0] word_tag;
  logic [LAT_EQ-1:0][TAG_W-1:0] tag_pipe;
  logic [LAT_EQ-1:0] marker_pipe;

  // word tag and commit marker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_tag <= '0;
      tag_pipe <= '0;
      marker_pipe <= '0;
    end else begin
      word_tag <= word_tag + TAG_W'(1);
      tag_pipe <= {tag_pipe[LAT_EQ-2:0], word_tag};
      marker_pipe <= {marker_pipe[LAT_EQ-2:0], in_if.marker};
    end
  end

  assign out_if.marker = marker_pipe[LAT_EQ-1];

  // subcarrier filters
  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    logic valid;

    mh_eq_sc u_sc (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_if.valid[sc]),
        .in_pilot  (in_if.pilot[sc]),
        .in_samples(in_if.samples[sc]),
        .coef      (coef_if.coef[sc]),
        .pair      (coef_if.pair[sc]),
        .out_valid (valid),
        .out_pilot (out_if.pilot[sc]),
        .out_data  (out_if.data[sc])
    );

    assign out_if.lane_valid[sc] = {NUM_LANES{valid}};
    assign out_if.tag[sc] = {NUM_LANES{tag_pipe[LAT_EQ-1]}};
  end

endmodule
