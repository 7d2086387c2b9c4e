module mh_eq_adapt
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    mh_sample_if.sink  in_if,
    mh_sym_if.sink     y_if,
    mh_sym_if.sink     z_if,
    mh_nco_if.sink     nco_if,
    mh_bps_if.sink     bps_if,
    mh_health_if.sink  health_if,
    mh_cfg_if.sink     cfg_if,
    mh_coef_if.source  coef_if,
    mh_status_if.adapt status_if,
    mh_adapt_if.source adapt_if
);

  localparam int INTERVAL_W = $clog2(ADAPT_INTERVAL);

  logic input_marker;
  logic started;
  logic [INTERVAL_W-1:0] interval_count;
  logic boundary;
  logic check_valid;
  logic [2:0] check_sc;
  logic degenerate;
  logic [NUM_SC-1:0][MODE_W-1:0] mode;
  logic [NUM_SC-1:0] reseed_align;

  // commit marker in the equalizer input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_marker <= 1'b0;
    end else begin
      input_marker <= in_if.marker;
    end
  end

  // the load that ends a datapath reset raises no restore
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (input_marker) begin
      started <= 1'b1;
    end
  end

  // own pilot intervals from the end of datapath reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interval_count <= '0;
    end else begin
      interval_count <= interval_count + 1'b1;
    end
  end

  assign boundary = interval_count == '1;

  // degenerate-solution check shared by all subcarriers
  mh_eq_adapt_degen #(
      .NUM_SC(NUM_SC)
  ) u_degen (
      .clk           (clk),
      .rst_n         (rst_n),
      .coef          (coef_if.coef),
      .interval_count(interval_count),
      .threshold     (cfg_if.adapt.degen_threshold),
      .result_valid  (check_valid),
      .result_sc     (check_sc),
      .degenerate    (degenerate)
  );

  // per subcarrier
  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    mh_eq_adapt_sc u_sc (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (in_if.valid[sc]),
        .in_samples  (in_if.samples[sc]),
        .y_valid     (y_if.lane_valid[sc][0]),
        .y           (y_if.data[sc]),
        .z           (z_if.data[sc]),
        .z_phase     (nco_if.phase[0]),
        .index       (bps_if.index[sc]),
        .cfg_mode    (cfg_if.sc[sc].adapt_mode),
        .cfg         (cfg_if.adapt),
        .boundary    (boundary),
        .locked      (nco_if.locked),
        .failed      (health_if.failed[sc]),
        .load        (input_marker && cfg_if.load[sc]),
        .load_restore(started),
        .load_coef   (cfg_if.coef[sc]),
        .check_sample(32'(interval_count) == sc),
        .check_result(check_valid && 32'(check_sc) == sc),
        .degenerate  (degenerate),
        .coef        (coef_if.coef[sc]),
        .pair        (coef_if.pair[sc]),
        .mode        (mode[sc]),
        .restore     (adapt_if.restore[sc]),
        .reseed_pulse(status_if.reseed[sc]),
        .reseed_align(reseed_align[sc])
    );

    assign adapt_if.acquiring[sc]  = mode[sc] == MODE_CMA || reseed_align[sc];
    assign status_if.acquiring[sc] = mode[sc] == MODE_CMA;
    assign status_if.tracking[sc]  = mode[sc] == MODE_DD;
  end

  assign status_if.mode = mode;
  assign status_if.coef = coef_if.coef;

endmodule
