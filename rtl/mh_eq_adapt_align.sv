module mh_eq_adapt_align
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            start,
    input cross_sum_t      cross_sum,
    input cross_sum_t      cross_sum_prev,
    input tap_state_pair_t held,

    output tap_state_pair_t rotated
);

  localparam int NUM_STEPS = NUM_POL * NUM_TAPS;
  localparam int FIRST_STEP = 8;
  localparam int CROSS_W = ADAPT_CROSS_SUM_W + 1;
  localparam int MAX_SHIFT = CROSS_W - ADAPT_CROSS_W;
  localparam int LAST_STEP = FIRST_STEP + NUM_STEPS + 1;
  localparam int STEP_W = $clog2(LAST_STEP + 1);
  localparam int PROD_W = ADAPT_STATE_W + PHASOR_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int ROUNDED_W = SUM_W - PHASOR_FRAC;
  localparam int STATE_MAX = (2 ** (ADAPT_STATE_W - 1)) - 1;
  localparam int STATE_MIN = -(2 ** (ADAPT_STATE_W - 1));

  function automatic logic signed [ADAPT_STATE_W-1:0] sat_state(
      input logic signed [ROUNDED_W-1:0] value);
    if (value > ROUNDED_W'(STATE_MAX)) return ADAPT_STATE_W'(STATE_MAX);
    if (value < ROUNDED_W'(STATE_MIN)) return ADAPT_STATE_W'(STATE_MIN);
    return value[ADAPT_STATE_W-1:0];
  endfunction

  logic start_q;
  logic running;
  logic [STEP_W-1:0] step;

  // sequence from the boundary
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      running <= 1'b0;
      step <= '0;
    end else begin
      start_q <= start;
      if (start) begin
        running <= 1'b1;
        step <= '0;
      end else if (running) begin
        running <= step != STEP_W'(LAST_STEP);
        step <= step + 1'b1;
      end
    end
  end

  // cross sums of the last two intervals
  logic signed [CROSS_W-1:0] cross_re;
  logic signed [CROSS_W-1:0] cross_im;
  logic signed [ADAPT_CROSS_W-1:0] scaled_re;
  logic signed [ADAPT_CROSS_W-1:0] scaled_im;
  logic [2:0] cross_valid;

  always_ff @(posedge clk) begin
    cross_re <= CROSS_W'(cross_sum.re) + CROSS_W'(cross_sum_prev.re);
    cross_im <= CROSS_W'(cross_sum.im) + CROSS_W'(cross_sum_prev.im);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cross_valid <= '0;
    end else begin
      cross_valid <= {cross_valid[1:0], start_q};
    end
  end

  // smallest shift that fits both components into the angle input
  function automatic logic fits(input logic signed [CROSS_W-1:0] value, input int shift);
    logic signed [CROSS_W-1:0] shifted;
    shifted = value >>> shift;
    return shifted >= -(CROSS_W'(1) <<< (ADAPT_CROSS_W - 1)) &&
        shifted < (CROSS_W'(1) <<< (ADAPT_CROSS_W - 1));
  endfunction

  always_ff @(posedge clk) begin
    int shift;
    shift = MAX_SHIFT;
    for (int candidate = MAX_SHIFT; candidate >= 0; candidate--) begin
      if (fits(cross_re, candidate) && fits(cross_im, candidate)) shift = candidate;
    end
    scaled_re <= ADAPT_CROSS_W'(cross_re >>> shift);
    scaled_im <= ADAPT_CROSS_W'(cross_im >>> shift);
  end

  // quarter of the cross-term angle
  logic angle_valid;
  logic signed [ANGLE_W-1:0] angle;
  phase_t alpha;
  phasor_t phasor;

  mh_fo_angle u_angle (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cross_valid[2]),
      .in_re    (scaled_re),
      .in_im    (scaled_im),
      .out_valid(angle_valid),
      .out_angle(angle)
  );

  always_ff @(posedge clk) begin
    if (angle_valid) begin
      alpha <= phase_t'((angle + ANGLE_W'(1 << (ADAPT_ANGLE_ROUND - 1))) >>> ADAPT_ANGLE_ROUND);
    end
  end

  mh_phasor u_phasor (
      .clk   (clk),
      .phase (alpha),
      .phasor(phasor)
  );

  // one tap per clock, row YX first
  localparam int SLOT_W = $clog2(NUM_STEPS);

  logic [STEP_W-1:0] tap_step;
  tap_state_t tap_in;
  logic [SLOT_W-1:0] tap_index;
  logic tap_valid;
  logic signed [PROD_W-1:0] re_cos;
  logic signed [PROD_W-1:0] im_sin;
  logic signed [PROD_W-1:0] im_cos;
  logic signed [PROD_W-1:0] re_sin;
  logic product_valid;
  logic [SLOT_W-1:0] product_index;

  assign tap_step = step - STEP_W'(FIRST_STEP);

  always_ff @(posedge clk) begin
    tap_in <= '0;
    for (int index = 0; index < NUM_STEPS; index++) begin
      if (tap_step == STEP_W'(index)) tap_in <= held[index/NUM_TAPS][index%NUM_TAPS];
    end
    tap_index <= tap_step[SLOT_W-1:0];
  end

  always_ff @(posedge clk) begin
    re_cos <= PROD_W'(tap_in.re * phasor.re);
    im_sin <= PROD_W'(tap_in.im * phasor.im);
    im_cos <= PROD_W'(tap_in.im * phasor.re);
    re_sin <= PROD_W'(tap_in.re * phasor.im);
    product_index <= tap_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_valid <= 1'b0;
      product_valid <= 1'b0;
    end else begin
      tap_valid <= running && step >= STEP_W'(FIRST_STEP) && step < STEP_W'(FIRST_STEP + NUM_STEPS);
      product_valid <= tap_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    sum_re = SUM_W'(re_cos) + SUM_W'(im_sin) + SUM_W'(1 << (PHASOR_FRAC - 1));
    sum_im = SUM_W'(im_cos) - SUM_W'(re_sin) + SUM_W'(1 << (PHASOR_FRAC - 1));
    if (product_valid) begin
      for (int index = 0; index < NUM_STEPS; index++) begin
        if (product_index == SLOT_W'(index)) begin
          rotated[index/NUM_TAPS][index%NUM_TAPS].re <= sat_state(
              ROUNDED_W'(sum_re >>> PHASOR_FRAC)
          );
          rotated[index/NUM_TAPS][index%NUM_TAPS].im <= sat_state(
              ROUNDED_W'(sum_im >>> PHASOR_FRAC)
          );
        end
      end
    end
  end

endmodule
