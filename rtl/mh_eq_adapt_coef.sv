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

  localparam int RE = 0;
  localparam int IM = 1;
  localparam int GRADIENT_W = ADAPT_PROD_W + 1;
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

  // both products of a component summed, then one rounding shift
  function automatic logic signed [GRADIENT_W-1:0] gradient(
      input logic signed [ADAPT_ERR_W-1:0] error_a, input logic signed [SAMPLE_W-1:0] sample_a,
      input logic signed [ADAPT_ERR_W-1:0] error_b, input logic signed [SAMPLE_W-1:0] sample_b,
      input logic negate_b, input logic [GAIN_W-1:0] shift);
    logic signed [GRADIENT_W-1:0] product_a;
    logic signed [GRADIENT_W-1:0] product_b;
    logic signed [GRADIENT_W-1:0] half;
    product_a = GRADIENT_W'(error_a * sample_a);
    product_b = GRADIENT_W'(error_b * sample_b);
    half = shift == '0 ? '0 : GRADIENT_W'(1) <<< (shift - 1'b1);
    return (negate_b ? product_a - product_b + half : product_a + product_b + half) >>> shift;
  endfunction

  function automatic tap_state_set_t identity_state();
    tap_state_set_t value = '0;
    value[ROW_XX][CENTER_TAP].re = ADAPT_STATE_W'(COEF_ONE << ADAPT_EXTRA_FRAC);
    value[ROW_YY][CENTER_TAP].re = ADAPT_STATE_W'(COEF_ONE << ADAPT_EXTRA_FRAC);
    return value;
  endfunction

  function automatic coef_set_t identity_coef();
    coef_set_t value = '0;
    value[ROW_XX][CENTER_TAP].re = COEF_W'(COEF_ONE);
    value[ROW_YY][CENTER_TAP].re = COEF_W'(COEF_ONE);
    return value;
  endfunction

  // Gradient of every tap, e conj(x) per output polarization, input polarization and sample,
  // registered already shifted so that the update clock has only one three-operand add.
  logic signed [GRADIENT_W-1:0] gradient_re[NUM_POL][NUM_POL][ADAPT_WINDOW];
  logic signed [GRADIENT_W-1:0] gradient_im[NUM_POL][NUM_POL][ADAPT_WINDOW];
  logic update_q;
  logic [GAIN_W-1:0] leak_q;

  always_ff @(posedge clk) begin
    logic signed [ADAPT_ERR_W-1:0] error_re;
    logic signed [ADAPT_ERR_W-1:0] error_im;
    for (int out_pol = 0; out_pol < NUM_POL; out_pol++) begin
      error_re = signed'(error[out_pol][RE]);
      error_im = signed'(error[out_pol][IM]);
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int index = 0; index < ADAPT_WINDOW; index++) begin
          gradient_re[out_pol][in_pol][index] <= gradient(
              error_re, window[in_pol][index].re, error_im, window[in_pol][index].im, 1'b0, mu
          );
          gradient_im[out_pol][in_pol][index] <= gradient(
              error_im, window[in_pol][index].re, error_re, window[in_pol][index].im, 1'b1, mu
          );
        end
      end
    end
    leak_q <= leak;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_q <= 1'b0;
    end else begin
      update_q <= update;
    end
  end

  // next state
  tap_state_set_t adapted;
  tap_state_set_t state_next;
  coef_set_t coef_next;
  coef_pair_set_t pair_next;

  // The leak shifts the magnitude, so for a negative tap it is one more than the floored shift
  // when a bit below the shift is set. It is added as the complement of the floored shift with a
  // carry-in, so the update stays one three-operand add.
  function automatic logic signed [SUM_W-1:0] leaked(input logic signed [ADAPT_STATE_W-1:0] value,
                                                     input logic signed [GRADIENT_W-1:0] step,
                                                     input logic [GAIN_W-1:0] leak_shift);
    logic [LEAK_SHIFT_W-1:0] shift;
    logic [ADAPT_STATE_W-1:0] low_mask;
    logic signed [ADAPT_STATE_W-1:0] leak_term;
    logic carry;
    shift = LEAK_SHIFT_W'(leak_shift) + LEAK_SHIFT_W'(LEAK_BASE);
    low_mask = ~({ADAPT_STATE_W{1'b1}} << shift);
    if (leak_shift == '0) begin
      leak_term = '0;
      carry = 1'b0;
    end else begin
      leak_term = ~(value >>> shift);
      carry = !(value[ADAPT_STATE_W-1] && |(value & low_mask));
    end
    return SUM_W'(value) + SUM_W'(step) + SUM_W'(leak_term) + SUM_W'(signed'({1'b0, carry}));
  endfunction

  always_comb begin
    for (int out_pol = 0; out_pol < NUM_POL; out_pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          tap_state_t current;
          current = state[NUM_POL*out_pol+in_pol][tap];
          adapted[NUM_POL*out_pol+in_pol][tap].re =
              sat_state(leaked(current.re, gradient_re[out_pol][in_pol][NUM_TAPS-1-tap], leak_q));
          adapted[NUM_POL*out_pol+in_pol][tap].im =
              sat_state(leaked(current.im, gradient_im[out_pol][in_pol][NUM_TAPS-1-tap], leak_q));
        end
      end
    end
  end

  always_comb begin
    state_next = state;

    if (update_q) begin
      state_next[ROW_XX] = adapted[ROW_XX];
      state_next[ROW_XY] = adapted[ROW_XY];
      if (!hold) begin
        state_next[ROW_YX] = adapted[ROW_YX];
        state_next[ROW_YY] = adapted[ROW_YY];
      end
    end

    if (reseed) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        state_next[ROW_YX][tap].re = sat_state(-SUM_W'(state[ROW_XY][NUM_TAPS-1-tap].re));
        state_next[ROW_YX][tap].im = state[ROW_XY][NUM_TAPS-1-tap].im;
        state_next[ROW_YY][tap].re = state[ROW_XX][NUM_TAPS-1-tap].re;
        state_next[ROW_YY][tap].im = sat_state(-SUM_W'(state[ROW_XX][NUM_TAPS-1-tap].im));
      end
    end

    if (align_write) begin
      state_next[ROW_YX] = rotated[0];
      state_next[ROW_YY] = rotated[1];
    end

    if (load) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          state_next[row][tap].re = ADAPT_STATE_W'(load_coef[row][tap].re) <<< ADAPT_EXTRA_FRAC;
          state_next[row][tap].im = ADAPT_STATE_W'(load_coef[row][tap].im) <<< ADAPT_EXTRA_FRAC;
        end
      end
    end
  end

  // coefficients and their sums, registered with the state
  function automatic coef_pair_set_t pairs_of(input coef_set_t value);
    coef_pair_set_t result;
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        result[row][tap].sum  = PAIR_W'(value[row][tap].re) + PAIR_W'(value[row][tap].im);
        result[row][tap].diff = PAIR_W'(value[row][tap].im) - PAIR_W'(value[row][tap].re);
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        coef_next[row][tap].re = state_next[row][tap].re[ADAPT_STATE_W-1-:COEF_W];
        coef_next[row][tap].im = state_next[row][tap].im[ADAPT_STATE_W-1-:COEF_W];
      end
    end
  end

  assign pair_next = pairs_of(coef_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= identity_state();
      coef  <= identity_coef();
      pair  <= pairs_of(identity_coef());
    end else begin
      state <= state_next;
      coef  <= coef_next;
      pair  <= pair_next;
    end
  end

endmodule
