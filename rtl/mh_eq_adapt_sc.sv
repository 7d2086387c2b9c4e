module mh_eq_adapt_sc
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       in_valid,
    input sample_pair_t               in_samples,
    input logic                       y_valid,
    input sym_pair_t                  y,
    input sym_pair_t                  z,
    input phase_t                     z_phase,
    input logic         [INDEX_W-1:0] index,

    input logic       [MODE_W-1:0] cfg_mode,
    // the degenerate threshold is read by the shared check
    /* verilator lint_off UNUSEDSIGNAL */
    input adapt_cfg_t              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    boundary,
    input logic                    locked,
    input logic                    failed,
    input logic                    load,
    input logic                    load_restore,
    input coef_set_t               load_coef,
    input logic                    check_sample,
    input logic                    check_result,
    input logic                    degenerate,

    output coef_set_t                   coef,
    output coef_pair_set_t              pair,
    output logic           [MODE_W-1:0] mode,
    output logic                        restore,
    output logic                        reseed_pulse,
    output logic                        reseed_align
);

  sample_t [NUM_POL-1:0][ADAPT_WINDOW-1:0] window;
  logic update;
  logic [NUM_POL-1:0][1:0][ADAPT_ERR_W-1:0] error;
  logic [GAIN_W-1:0] mu;
  logic [GAIN_W-1:0] leak;
  logic settled;
  cross_sum_t cross_sum;
  cross_sum_t cross_sum_prev;
  sym_t [NUM_POL-1:0] y_lane0;
  sym_t [NUM_POL-1:0] z_lane0;
  logic hold;
  logic reseed;
  logic align_start;
  logic align_write;
  tap_state_set_t state;
  tap_state_pair_t held;
  tap_state_pair_t rotated;

  // lane-0 sample windows
  mh_eq_adapt_delay u_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_samples(in_samples),
      .window    (window)
  );

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
    assign y_lane0[pol] = y[pol][0];
    assign z_lane0[pol] = z[pol][0];
  end

  // error per mode
  mh_eq_adapt_error u_error (
      .clk       (clk),
      .rst_n     (rst_n),
      .y_valid   (y_valid),
      .y         (y_lane0),
      .z         (z_lane0),
      .z_phase   (z_phase),
      .index     (index),
      .mode      (mode),
      .locked    (locked),
      .cma_radius(cfg.cma_radius),
      .mu_cma    (cfg.mu_cma),
      .mu_dd     (cfg.mu_dd),
      .leak_shift(cfg.leak_shift),
      .update    (update),
      .error     (error),
      .mu        (mu),
      .leak      (leak)
  );

  // interval statistics
  mh_eq_adapt_stats u_stats (
      .clk           (clk),
      .rst_n         (rst_n),
      .y_valid       (y_valid),
      .y             (y),
      .z             (z),
      .cma_radius    (cfg.cma_radius),
      .cma_threshold (cfg.cma_threshold),
      .boundary      (boundary),
      .settled       (settled),
      .cross_sum     (cross_sum),
      .cross_sum_prev(cross_sum_prev)
  );

  // mode, alignment and re-seed control
  mh_eq_adapt_control u_control (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_mode     (cfg_mode),
      .cma_intervals(cfg.cma_intervals),
      .boundary     (boundary),
      .settled      (settled),
      .locked       (locked),
      .failed       (failed),
      .load         (load),
      .load_restore (load_restore),
      .check_sample (check_sample),
      .check_result (check_result),
      .degenerate   (degenerate),
      .mode         (mode),
      .hold         (hold),
      .reseed       (reseed),
      .align_start  (align_start),
      .align_write  (align_write),
      .restore      (restore),
      .reseed_pulse (reseed_pulse),
      .reseed_align (reseed_align)
  );

  // second row rotation
  assign held[0] = state[ROW_YX];
  assign held[1] = state[ROW_YY];

  mh_eq_adapt_align u_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (align_start),
      .cross_sum     (cross_sum),
      .cross_sum_prev(cross_sum_prev),
      .held          (held),
      .rotated       (rotated)
  );

  // coefficient state
  mh_eq_adapt_coef u_coef (
      .clk        (clk),
      .rst_n      (rst_n),
      .window     (window),
      .update     (update),
      .error      (error),
      .mu         (mu),
      .leak       (leak),
      .hold       (hold),
      .reseed     (reseed),
      .align_write(align_write),
      .rotated    (rotated),
      .load       (load),
      .load_coef  (load_coef),
      .state      (state),
      .coef       (coef),
      .pair       (pair)
  );

endmodule
