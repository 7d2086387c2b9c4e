module mh_eq_adapt_tap_checker
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       update,
    input logic       reseed,
    input logic       align_write,
    input tap_state_t rotated,
    input logic       load,
    input coef_t      load_coef,

    input tap_state_t state,
    input coef_t      coef
);

  logic was_running;
  logic update_q;
  logic reseed_q;
  logic align_write_q;
  logic load_q;
  tap_state_t rotated_q;
  tap_state_t loaded_q;
  tap_state_t state_q;

  // values of the previous clock, used only when rst_n was high in it
  always_ff @(posedge clk) begin
    was_running <= rst_n;
    update_q <= update;
    reseed_q <= reseed;
    align_write_q <= align_write;
    load_q <= load;
    rotated_q <= rotated;
    loaded_q.re <= ADAPT_STATE_W'(load_coef.re) <<< ADAPT_EXTRA_FRAC;
    loaded_q.im <= ADAPT_STATE_W'(load_coef.im) <<< ADAPT_EXTRA_FRAC;
    state_q <= state;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the coefficient is the rounded-down state
  a_coef_of_state :
  assert property (coef.re == state.re[ADAPT_STATE_W-1-:COEF_W] &&
                   coef.im == state.im[ADAPT_STATE_W-1-:COEF_W]);

  // a load is taken whole, fraction bits cleared
  a_load :
  assert property (was_running && load_q |-> state == loaded_q);

  a_rotation :
  assert property (was_running && align_write_q && !load_q |-> state == rotated_q);

  // the fraction bits move only for a reason too
  a_state_held :
  assert property (was_running && !update_q && !reseed_q && !align_write_q && !load_q |->
                   state == state_q);

endmodule

bind mh_eq_adapt_tap mh_eq_adapt_tap_checker u_tap_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .update     (update),
    .reseed     (reseed),
    .align_write(align_write),
    .rotated    (rotated),
    .load       (load),
    .load_coef  (load_coef),
    .state      (state),
    .coef       (coef)
);
