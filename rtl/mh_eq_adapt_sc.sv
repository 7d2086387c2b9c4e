module mh_eq_adapt_sc
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   commit,
    input logic                   load,
    input coef_set_t              load_coef,
    input logic      [MODE_W-1:0] cfg_mode,

    output coef_set_t              coef,
    output coef_pair_set_t         pair,
    output logic      [MODE_W-1:0] mode
);

  localparam int EXTRA_FRAC = 8;
  localparam int STATE_W = COEF_W + EXTRA_FRAC;

  typedef struct packed {
    logic signed [STATE_W-1:0] re;
    logic signed [STATE_W-1:0] im;
  } state_t;

  typedef state_t [NUM_ROWS-1:0][NUM_TAPS-1:0] state_set_t;

  function automatic state_set_t identity_state();
    state_set_t value = '0;
    value[ROW_XX][CENTER_TAP].re = STATE_W'(COEF_ONE << EXTRA_FRAC);
    value[ROW_YY][CENTER_TAP].re = STATE_W'(COEF_ONE << EXTRA_FRAC);
    return value;
  endfunction

  function automatic logic signed [COEF_W-1:0] round_state(input logic signed [STATE_W-1:0] value);
    logic signed [STATE_W:0] biased;
    logic signed [STATE_W-EXTRA_FRAC:0] shifted;
    biased  = (STATE_W + 1)'(value) + (STATE_W + 1)'(1 << (EXTRA_FRAC - 1));
    shifted = (STATE_W - EXTRA_FRAC + 1)'(biased >>> EXTRA_FRAC);
    if (shifted > (2 ** (COEF_W - 1)) - 1) return COEF_W'((2 ** (COEF_W - 1)) - 1);
    if (shifted < -(2 ** (COEF_W - 1))) return COEF_W'(-(2 ** (COEF_W - 1)));
    return shifted[COEF_W-1:0];
  endfunction

  state_set_t     state;
  state_set_t     state_next;
  coef_set_t      coef_next;
  coef_pair_set_t pair_next;

  // next coefficient state
  always_comb begin
    state_next = state;
    if (load) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          state_next[row][tap].re = STATE_W'(load_coef[row][tap].re) <<< EXTRA_FRAC;
          state_next[row][tap].im = STATE_W'(load_coef[row][tap].im) <<< EXTRA_FRAC;
        end
      end
    end
  end

  // the rounded copy is registered with the state to keep the rounding out of the multiplier path
  always_comb begin
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        coef_next[row][tap].re = round_state(state_next[row][tap].re);
        coef_next[row][tap].im = round_state(state_next[row][tap].im);
        pair_next[row][tap].sum = (COEF_W + 1)'(coef_next[row][tap].re) + (COEF_W + 1)'(coef_next[row][tap].im);
        pair_next[row][tap].diff = (COEF_W + 1)'(coef_next[row][tap].im) - (COEF_W + 1)'(coef_next[row][tap].re);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= identity_state();
      coef <= '0;
      coef[ROW_XX][CENTER_TAP].re <= COEF_W'(COEF_ONE);
      coef[ROW_YY][CENTER_TAP].re <= COEF_W'(COEF_ONE);
      pair <= '0;
      pair[ROW_XX][CENTER_TAP].sum <= (COEF_W + 1)'(COEF_ONE);
      pair[ROW_XX][CENTER_TAP].diff <= -(COEF_W + 1)'(COEF_ONE);
      pair[ROW_YY][CENTER_TAP].sum <= (COEF_W + 1)'(COEF_ONE);
      pair[ROW_YY][CENTER_TAP].diff <= -(COEF_W + 1)'(COEF_ONE);
    end else begin
      state <= state_next;
      coef  <= coef_next;
      pair  <= pair_next;
    end
  end

  // adaptation mode in use, taken at every commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode <= MODE_FROZEN;
    end else if (commit) begin
      mode <= cfg_mode;
    end
  end

endmodule
