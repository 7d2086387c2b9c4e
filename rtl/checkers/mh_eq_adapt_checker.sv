module mh_eq_adapt_checker
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    // same modports as the unit, read only
    mh_sample_if.sink  in_if,
    mh_cfg_if.sink     cfg_if,
    mh_coef_if.source  coef_if,
    mh_status_if.adapt status_if
);

  logic marker_at_input;
  logic load_done;
  logic was_running;
  logic [NUM_SC-1:0] load_previous;
  coef_set_t [NUM_SC-1:0] cfg_coef_previous;
  coef_set_t [NUM_SC-1:0] coef_previous;
  logic [NUM_SC-1:0][MODE_W-1:0] cfg_mode_previous;
  logic [NUM_SC-1:0][MODE_W-1:0] mode_previous;
  coef_set_t identity;

  always_comb begin
    identity = '0;
    identity[ROW_XX][CENTER_TAP].re = COEF_W'(COEF_ONE);
    identity[ROW_YY][CENTER_TAP].re = COEF_W'(COEF_ONE);
  end

  // load_done is high in the clock after a load edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_at_input <= 1'b0;
      load_done <= 1'b0;
    end else begin
      marker_at_input <= in_if.marker;
      load_done <= marker_at_input;
    end
  end

  // values of the previous clock, used only when rst_n was high in it
  always_ff @(posedge clk) begin
    was_running <= rst_n;
    load_previous <= cfg_if.load;
    cfg_coef_previous <= cfg_if.coef;
    coef_previous <= coef_if.coef;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      cfg_mode_previous[sc] <= cfg_if.sc[sc].adapt_mode;
    end
    mode_previous <= status_if.mode;
  end

  a_reseed_zero :
  assert property (@(posedge clk) disable iff (!rst_n) status_if.reseed == '0);

  a_status_coef :
  assert property (@(posedge clk) disable iff (!rst_n) status_if.coef == coef_if.coef);

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    a_reset_identity :
    assert property (@(posedge clk) disable iff (!rst_n)
        !was_running |-> coef_if.coef[sc] == identity);

    a_reset_mode :
    assert property (@(posedge clk) disable iff (!rst_n)
        !was_running |-> status_if.mode[sc] == MODE_FROZEN);

    a_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_done && load_previous[sc] |-> coef_if.coef[sc] == cfg_coef_previous[sc]);

    a_frozen :
    assert property (@(posedge clk) disable iff (!rst_n)
        was_running && !(load_done && load_previous[sc]) |-> coef_if.coef[sc] == coef_previous[sc]);

    a_mode_latched :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_done |-> status_if.mode[sc] == cfg_mode_previous[sc]);

    a_mode_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        was_running && !load_done |-> status_if.mode[sc] == mode_previous[sc]);
  end

endmodule

bind mh_eq_adapt mh_eq_adapt_checker #(
    .NUM_SC(NUM_SC)
) u_eq_adapt_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_if    (in_if),
    .cfg_if   (cfg_if),
    .coef_if  (coef_if),
    .status_if(status_if)
);
