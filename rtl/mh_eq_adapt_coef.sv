module mh_eq_adapt_coef
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input sample_t [NUM_POL-1:0][ADAPT_WINDOW-1:0] window,
    input logic update,
    input logic [NUM_POL-1:0][1:0][ADAPT_ERR_W-1:0] error,
    input logic [GAIN_W-1:0] mu,
    input logic [GAIN_W-1:0] leak,

    input logic            hold,
    input logic            reseed,
    input logic            align_write,
    input tap_state_pair_t rotated,
    input logic            load,
    input coef_set_t       load_coef,

    output tap_state_set_t state,
    output coef_set_t      coef,
    output coef_pair_set_t pair
);

  logic update_q;
  logic [GAIN_W-1:0] leak_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_q <= 1'b0;
    end else begin
      update_q <= update;
    end
  end

  always_ff @(posedge clk) leak_q <= leak;

  // one update per coefficient, tap t on window sample NUM_TAPS - 1 - t
  for (genvar out_pol = 0; out_pol < NUM_POL; out_pol++) begin : g_out
    for (genvar in_pol = 0; in_pol < NUM_POL; in_pol++) begin : g_in
      localparam int ROW = NUM_POL * out_pol + in_pol;
      localparam bit SECOND = ROW == ROW_YX || ROW == ROW_YY;
      localparam bit DIRECT = ROW == ROW_XX || ROW == ROW_YY;
      localparam int SOURCE = ROW == ROW_YX ? ROW_XY : ROW_XX;
      localparam int SECOND_ROW = SECOND ? ROW - ROW_YX : 0;

      for (genvar tap = 0; tap < NUM_TAPS; tap++) begin : g_tap
        mh_eq_adapt_tap u_tap (
            .clk        (clk),
            .rst_n      (rst_n),
            .identity   (DIRECT && tap == CENTER_TAP),
            .sample     (window[in_pol][NUM_TAPS-1-tap]),
            .error      (error[out_pol]),
            .mu         (mu),
            .leak       (leak_q),
            .update     (update_q && !(SECOND && hold)),
            .reseed     (SECOND && reseed),
            .seed_negate(ROW == ROW_YX),
            .seed       (state[SOURCE][NUM_TAPS-1-tap]),
            .align_write(SECOND && align_write),
            .rotated    (rotated[SECOND_ROW][tap]),
            .load       (load),
            .load_coef  (load_coef[ROW][tap]),
            .state      (state[ROW][tap]),
            .coef       (coef[ROW][tap]),
            .pair       (pair[ROW][tap])
        );
      end
    end
  end

endmodule
