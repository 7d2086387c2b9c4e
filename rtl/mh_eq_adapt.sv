module mh_eq_adapt
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    mh_sample_if.sink  in_if,
    mh_cfg_if.sink     cfg_if,
    mh_coef_if.source  coef_if,
    mh_status_if.adapt status_if,
    mh_adapt_if.source adapt_if
);

  logic input_marker;
  logic [NUM_SC-1:0] restore;

  // commit marker in the equalizer input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_marker <= 1'b0;
    end else begin
      input_marker <= in_if.marker;
    end
  end

  // coefficient state per subcarrier
  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    mh_eq_adapt_sc u_sc (
        .clk      (clk),
        .rst_n    (rst_n),
        .commit   (input_marker),
        .load     (input_marker && cfg_if.load[sc]),
        .load_coef(cfg_if.coef[sc]),
        .cfg_mode (cfg_if.sc[sc].adapt_mode),
        .coef     (coef_if.coef[sc]),
        .pair     (coef_if.pair[sc]),
        .mode     (status_if.mode[sc])
    );
  end

  // restore follows a commit load by one clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restore <= '0;
    end else begin
      restore <= input_marker ? cfg_if.load : '0;
    end
  end

  assign adapt_if.acquiring = '0;
  assign adapt_if.restore = restore;

  assign status_if.reseed = '0;
  assign status_if.coef = coef_if.coef;

endmodule
