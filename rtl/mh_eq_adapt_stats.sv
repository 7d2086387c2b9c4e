module mh_eq_adapt_stats
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             y_valid,
    input sym_pair_t        y,
    input sym_pair_t        z,
    input logic      [15:0] cma_radius,
    input logic      [15:0] cma_threshold,
    input logic             boundary,

    output logic       settled,
    output cross_sum_t cross_sum,
    output cross_sum_t cross_sum_prev
);

  localparam int DEPTH = 6;
  localparam int Y_SQUARE = 2;
  localparam int Q_W = 8;
  localparam int Q_MAX = 127;
  localparam int U_W = 13;
  localparam int U_SHIFT = 3;
  localparam int V_W = 12;
  localparam int V_SHIFT = 10;
  localparam int LANE_SUM_W = ADAPT_WORD_SUM_W;
  localparam int CROSS_PROD_W = 2 * LANE_SUM_W;
  localparam int WIDE_SYM_W = SYM_W + 1;
  localparam int SQUARE_SUM_W = 2 * Q_W + 2;
  localparam int FOURTH_SUM_W = 2 * U_W + 2;
  localparam int SQUARE_W = 2 * SYM_W;
  localparam int POWER_W = SQUARE_W + 2;
  localparam int TALLY_W = $clog2(ADAPT_INTERVAL) + 1;
  localparam int V_MAX = (2 ** (V_W - 1)) - 1;
  localparam int V_MIN = -(2 ** (V_W - 1));

  function automatic logic signed [Q_W-1:0] quantize(input logic signed [SYM_W-1:0] value);
    logic signed [WIDE_SYM_W-1:0] rounded;
    rounded = (WIDE_SYM_W'(value) + WIDE_SYM_W'(2)) >>> 2;
    if (rounded > WIDE_SYM_W'(Q_MAX)) return Q_W'(Q_MAX);
    if (rounded < -WIDE_SYM_W'(Q_MAX)) return Q_W'(-Q_MAX);
    return rounded[Q_W-1:0];
  endfunction

  function automatic logic signed [V_W-1:0] clamp_fourth(
      input logic signed [FOURTH_SUM_W-1:0] value);
    logic signed [FOURTH_SUM_W-1:0] rounded;
    rounded = (value + FOURTH_SUM_W'(1 << (V_SHIFT - 1))) >>> V_SHIFT;
    if (rounded > FOURTH_SUM_W'(V_MAX)) return V_W'(V_MAX);
    if (rounded < FOURTH_SUM_W'(V_MIN)) return V_W'(V_MIN);
    return rounded[V_W-1:0];
  endfunction

  logic [DEPTH-1:0] valid_pipe;
  sym_t [Y_SQUARE:0][NUM_POL-1:0] y_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[DEPTH-2:0], y_valid};
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) y_pipe[0][pol] <= y[pol][0];
    for (int stage = 1; stage <= Y_SQUARE; stage++) y_pipe[stage] <= y_pipe[stage-1];
  end

  // fourth power of every frequency-corrected symbol
  logic signed [U_W-1:0] u_re[NUM_POL][NUM_LANES];
  logic signed [U_W-1:0] u_im[NUM_POL][NUM_LANES];
  logic signed [V_W-1:0] v_re[NUM_POL][NUM_LANES];
  logic signed [V_W-1:0] v_im[NUM_POL][NUM_LANES];

  always_ff @(posedge clk) begin
    logic signed [Q_W-1:0] q_re;
    logic signed [Q_W-1:0] q_im;
    logic signed [SQUARE_SUM_W-1:0] square_re;
    logic signed [SQUARE_SUM_W-1:0] square_im;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        q_re = quantize(z[pol][lane].re);
        q_im = quantize(z[pol][lane].im);
        square_re = SQUARE_SUM_W'(q_re * q_re) - SQUARE_SUM_W'(q_im * q_im) +
            SQUARE_SUM_W'(1 << (U_SHIFT - 1));
        square_im = (SQUARE_SUM_W'(q_re * q_im) <<< 1) + SQUARE_SUM_W'(1 << (U_SHIFT - 1));
        u_re[pol][lane] <= U_W'(square_re >>> U_SHIFT);
        u_im[pol][lane] <= U_W'(square_im >>> U_SHIFT);

        v_re[pol][lane] <= clamp_fourth(
            FOURTH_SUM_W'(u_re[pol][lane] * u_re[pol][lane]) -
                                        FOURTH_SUM_W'(u_im[pol][lane] * u_im[pol][lane])
        );
        v_im[pol][lane] <= clamp_fourth(FOURTH_SUM_W'(u_re[pol][lane] * u_im[pol][lane]) <<< 1);
      end
    end
  end

  // sum over the lanes
  logic signed [LANE_SUM_W-1:0] lane_sum_re[NUM_POL];
  logic signed [LANE_SUM_W-1:0] lane_sum_im[NUM_POL];

  always_ff @(posedge clk) begin
    logic signed [LANE_SUM_W-1:0] total_re;
    logic signed [LANE_SUM_W-1:0] total_im;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      total_re = '0;
      total_im = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        total_re += LANE_SUM_W'(v_re[pol][lane]);
        total_im += LANE_SUM_W'(v_im[pol][lane]);
      end
      lane_sum_re[pol] <= total_re;
      lane_sum_im[pol] <= total_im;
    end
  end

  // Y times conj(X) of one word, so the common phase of the word cancels
  logic signed [CROSS_PROD_W-1:0] cross_rr;
  logic signed [CROSS_PROD_W-1:0] cross_ii;
  logic signed [CROSS_PROD_W-1:0] cross_ir;
  logic signed [CROSS_PROD_W-1:0] cross_ri;

  always_ff @(posedge clk) begin
    cross_rr <= CROSS_PROD_W'(lane_sum_re[POL_Y] * lane_sum_re[POL_X]);
    cross_ii <= CROSS_PROD_W'(lane_sum_im[POL_Y] * lane_sum_im[POL_X]);
    cross_ir <= CROSS_PROD_W'(lane_sum_im[POL_Y] * lane_sum_re[POL_X]);
    cross_ri <= CROSS_PROD_W'(lane_sum_re[POL_Y] * lane_sum_im[POL_X]);
  end

  // dispersion of both polarizations
  logic [SQUARE_W-1:0] power[NUM_POL];
  logic [POWER_W-1:0] deviation[NUM_POL];
  logic [POWER_W-1:0] deviation_sum;

  always_ff @(posedge clk) begin
    logic signed [POWER_W-1:0] difference;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      power[pol] <= SQUARE_W'(y_pipe[Y_SQUARE][pol].re * y_pipe[Y_SQUARE][pol].re) +
          SQUARE_W'(y_pipe[Y_SQUARE][pol].im * y_pipe[Y_SQUARE][pol].im);
      difference = signed'(POWER_W'(power[pol])) - signed'(POWER_W'(cma_radius) <<< 6);
      deviation[pol] <= difference < 0 ? POWER_W'(-difference) : POWER_W'(difference);
    end
    deviation_sum <= deviation[POL_X] + deviation[POL_Y];
  end

  // interval sums, closed at the boundary with the contribution of that clock
  logic [ADAPT_DISP_W-1:0] dispersion;
  logic [TALLY_W-1:0] count;
  cross_sum_t running_cross;
  logic [ADAPT_DISP_W-1:0] dispersion_total;
  logic [TALLY_W-1:0] count_total;
  cross_sum_t cross_total;
  logic contribution;

  assign contribution = valid_pipe[DEPTH-1];
  assign dispersion_total = dispersion + (contribution ? ADAPT_DISP_W'(deviation_sum) : '0);
  assign count_total = count + TALLY_W'(contribution);

  always_comb begin
    cross_total = running_cross;
    if (contribution) begin
      cross_total.re = running_cross.re + ADAPT_CROSS_SUM_W'(cross_rr) + ADAPT_CROSS_SUM_W'(cross_ii);
      cross_total.im = running_cross.im + ADAPT_CROSS_SUM_W'(cross_ir) - ADAPT_CROSS_SUM_W'(cross_ri);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispersion <= '0;
      count <= '0;
      running_cross <= '0;
      cross_sum <= '0;
      cross_sum_prev <= '0;
    end else if (boundary) begin
      dispersion <= '0;
      count <= '0;
      running_cross <= '0;
      cross_sum <= cross_total;
      cross_sum_prev <= cross_sum;
    end else begin
      dispersion <= dispersion_total;
      count <= count_total;
      running_cross <= cross_total;
    end
  end

  assign settled = count_total == TALLY_W'(ADAPT_INTERVAL) &&
      (dispersion_total >> ADAPT_DISP_SHIFT) < ADAPT_DISP_W'(cma_threshold);

endmodule
