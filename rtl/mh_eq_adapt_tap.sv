module mh_eq_adapt_tap
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic identity,

    input sample_t                               sample,
    input logic    [       1:0][ADAPT_ERR_W-1:0] error,
    input logic    [GAIN_W-1:0]                  mu,
    input logic    [GAIN_W-1:0]                  leak,
    input logic                                  update,

    input logic       reseed,
    input logic       seed_negate,
    input tap_state_t seed,
    input logic       align_write,
    input tap_state_t rotated,
    input logic       load,
    input coef_t      load_coef,

    output tap_state_t state,
    output coef_t      coef,
    output coef_pair_t pair
);

  localparam int RE = 0;
  localparam int IM = 1;
  localparam int GRADIENT_W = ADAPT_PROD_W + 1;
  localparam int SCALED_W = GRADIENT_W + 1;
  localparam int SUM_W = ADAPT_PROD_W + 2;
  localparam int PAIR_W = COEF_W + 1;
  // the leak shift starts at 4 so that the 4-bit field also reaches leaks far below the DD step
  localparam int LEAK_BASE = 4;
  localparam int LEAK_SHIFT_W = GAIN_W + 1;
  localparam int STATE_MAX = (2 ** (ADAPT_STATE_W - 1)) - 1;
  localparam int STATE_MIN = -(2 ** (ADAPT_STATE_W - 1));

  function automatic logic signed [ADAPT_STATE_W-1:0] sat_state(
      input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(STATE_MAX)) return ADAPT_STATE_W'(STATE_MAX);
    if (value < SUM_W'(STATE_MIN)) return ADAPT_STATE_W'(STATE_MIN);
    return value[ADAPT_STATE_W-1:0];
  endfunction

  // Both products of a component are summed and registered as 2 P >>> mu, so that mu steers
  // only the shifter at the end of the product path. The low bit is the rounding half, which the
  // update adds as a carry, because (P + 2^(mu-1)) >>> mu is (2 P >>> mu) >>> 1 plus that bit.
  function automatic logic signed [SCALED_W-1:0] gradient(
      input logic signed [ADAPT_ERR_W-1:0] error_a, input logic signed [SAMPLE_W-1:0] sample_a,
      input logic signed [ADAPT_ERR_W-1:0] error_b, input logic signed [SAMPLE_W-1:0] sample_b,
      input logic negate_b, input logic [GAIN_W-1:0] shift);
    logic signed [GRADIENT_W-1:0] product_a;
    logic signed [GRADIENT_W-1:0] product_b;
    logic signed [GRADIENT_W-1:0] sum;
    logic signed [  SCALED_W-1:0] doubled;
    product_a = GRADIENT_W'(error_a * sample_a);
    product_b = GRADIENT_W'(error_b * sample_b);
    sum = negate_b ? product_a - product_b : product_a + product_b;
    doubled = {sum, 1'b0};
    return doubled >>> shift;
  endfunction

  // The leak shifts the magnitude, so for a negative tap it is one more than the floored shift
  // when a bit below the shift is set. It is added as the complement of the floored shift with a
  // carry-in, so the update stays one three-operand add with two carries.
  function automatic logic signed [SUM_W-1:0] leaked(input logic signed [ADAPT_STATE_W-1:0] value,
                                                     input logic signed [SCALED_W-1:0] scaled,
                                                     input logic [GAIN_W-1:0] leak_shift);
    logic signed [GRADIENT_W-1:0] step;
    logic [LEAK_SHIFT_W-1:0] shift;
    logic [ADAPT_STATE_W-1:0] low_mask;
    logic signed [ADAPT_STATE_W-1:0] leak_term;
    logic carry;
    step = scaled[SCALED_W-1:1];
    shift = LEAK_SHIFT_W'(leak_shift) + LEAK_SHIFT_W'(LEAK_BASE);
    low_mask = ~({ADAPT_STATE_W{1'b1}} << shift);
    if (leak_shift == '0) begin
      leak_term = '0;
      carry = 1'b0;
    end else begin
      leak_term = ~(value >>> shift);
      carry = !(value[ADAPT_STATE_W-1] && |(value & low_mask));
    end
    return SUM_W'(value) + SUM_W'(step) + SUM_W'(leak_term) + SUM_W'(signed'({1'b0, carry})) +
        SUM_W'(signed'({1'b0, scaled[0]}));
  endfunction

  function automatic coef_pair_t pair_of(input coef_t value);
    coef_pair_t result;
    result.sum  = PAIR_W'(value.re) + PAIR_W'(value.im);
    result.diff = PAIR_W'(value.im) - PAIR_W'(value.re);
    return result;
  endfunction

  function automatic coef_t coef_of(input tap_state_t value);
    coef_t result;
    result.re = value.re[ADAPT_STATE_W-1-:COEF_W];
    result.im = value.im[ADAPT_STATE_W-1-:COEF_W];
    return result;
  endfunction

  coef_t reset_coef;
  logic signed [SCALED_W-1:0] gradient_re;
  logic signed [SCALED_W-1:0] gradient_im;
  tap_state_t adapted;
  tap_state_t seeded;
  tap_state_t state_next;
  coef_pair_t pair_next;

  // gradient e conj(x)
  always_ff @(posedge clk) begin
    gradient_re <= gradient(signed'(error[RE]), sample.re, signed'(error[IM]), sample.im, 1'b0, mu);
    gradient_im <= gradient(signed'(error[IM]), sample.re, signed'(error[RE]), sample.im, 1'b1, mu);
  end

  // leaked and saturated step
  assign adapted.re = sat_state(leaked(state.re, gradient_re, leak));
  assign adapted.im = sat_state(leaked(state.im, gradient_im, leak));

  // re-seed from the conjugate of the mirrored tap, negated for a cross row
  assign seeded.re  = seed_negate ? sat_state(-SUM_W'(seed.re)) : seed.re;
  assign seeded.im  = seed_negate ? seed.im : sat_state(-SUM_W'(seed.im));

  // Load wins over rotation, re-seed and update. The sums are formed for every candidate and then
  // selected, so that the controls, which reach all taps of a row, only drive the selects.
  always_comb begin
    state_next = state;
    pair_next  = pair;
    if (update) begin
      state_next = adapted;
      pair_next  = pair_of(coef_of(adapted));
    end
    if (reseed) begin
      state_next = seeded;
      pair_next  = pair_of(coef_of(seeded));
    end
    if (align_write) begin
      state_next = rotated;
      pair_next  = pair_of(coef_of(rotated));
    end
    if (load) begin
      state_next.re = ADAPT_STATE_W'(load_coef.re) <<< ADAPT_EXTRA_FRAC;
      state_next.im = ADAPT_STATE_W'(load_coef.im) <<< ADAPT_EXTRA_FRAC;
      pair_next = pair_of(load_coef);
    end
  end

  // coefficient and its sums, registered with the state
  assign reset_coef.re = identity ? COEF_W'(COEF_ONE) : '0;
  assign reset_coef.im = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state.re <= ADAPT_STATE_W'(reset_coef.re) <<< ADAPT_EXTRA_FRAC;
      state.im <= '0;
      coef <= reset_coef;
      pair <= pair_of(reset_coef);
    end else begin
      state <= state_next;
      coef  <= coef_of(state_next);
      pair  <= pair_next;
    end
  end

endmodule
