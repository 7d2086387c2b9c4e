module mh_eq_adapt_stats
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               y_valid,
    input sym_t [NUM_POL-1:0] y,
    input logic [       15:0] cma_radius,
    input logic [       15:0] cma_threshold,
    input logic               boundary,

    output logic                            settled,
    output logic signed [ADAPT_CROSS_W-1:0] cross_re,
    output logic signed [ADAPT_CROSS_W-1:0] cross_im
);

  localparam int DEPTH = 6;
  localparam int Y_SQUARE = 2;
  localparam int Q_W = 8;
  localparam int Q_MAX = 127;
  localparam int U_PROD_W = 2 * Q_W;
  localparam int U_W = 10;
  localparam int V_PROD_W = 2 * U_W;
  localparam int V_W = 12;
  localparam int C_PROD_W = 2 * V_W;
  localparam int C_W = 16;
  localparam int WIDE_SYM_W = SYM_W + 1;
  localparam int SQUARE_SUM_W = U_PROD_W + 2;
  localparam int FOURTH_SUM_W = V_PROD_W + 2;
  localparam int CROSS_SUM_W = C_PROD_W + 1;
  localparam int SQUARE_W = 2 * SYM_W;
  localparam int POWER_W = SQUARE_W + 2;
  localparam int TALLY_W = $clog2(ADAPT_INTERVAL) + 1;

  function automatic logic signed [Q_W-1:0] quantize(input logic signed [SYM_W-1:0] value);
    logic signed [WIDE_SYM_W-1:0] rounded;
    rounded = (WIDE_SYM_W'(value) + WIDE_SYM_W'(2)) >>> 2;
    if (rounded > WIDE_SYM_W'(Q_MAX)) return Q_W'(Q_MAX);
    if (rounded < -WIDE_SYM_W'(Q_MAX)) return Q_W'(-Q_MAX);
    return rounded[Q_W-1:0];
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
    y_pipe <= {y_pipe[Y_SQUARE-1:0], y};
  end

  // fourth power of each polarization
  logic signed [U_PROD_W-1:0] q_rr[NUM_POL];
  logic signed [U_PROD_W-1:0] q_ii[NUM_POL];
  logic signed [U_PROD_W-1:0] q_ri[NUM_POL];
  logic signed [U_W-1:0] u_re[NUM_POL];
  logic signed [U_W-1:0] u_im[NUM_POL];
  logic signed [V_PROD_W-1:0] u_rr[NUM_POL];
  logic signed [V_PROD_W-1:0] u_ii[NUM_POL];
  logic signed [V_PROD_W-1:0] u_ri[NUM_POL];
  logic signed [V_W-1:0] v_re[NUM_POL];
  logic signed [V_W-1:0] v_im[NUM_POL];

  always_ff @(posedge clk) begin
    logic signed [Q_W-1:0] q_re;
    logic signed [Q_W-1:0] q_im;
    logic signed [SQUARE_SUM_W-1:0] square_re;
    logic signed [SQUARE_SUM_W-1:0] square_im;
    logic signed [FOURTH_SUM_W-1:0] fourth_re;
    logic signed [FOURTH_SUM_W-1:0] fourth_im;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      q_re = quantize(y[pol].re);
      q_im = quantize(y[pol].im);
      q_rr[pol] <= U_PROD_W'(q_re * q_re);
      q_ii[pol] <= U_PROD_W'(q_im * q_im);
      q_ri[pol] <= U_PROD_W'(q_re * q_im);

      square_re = SQUARE_SUM_W'(q_rr[pol]) - SQUARE_SUM_W'(q_ii[pol]) + SQUARE_SUM_W'(32);
      square_im = (SQUARE_SUM_W'(q_ri[pol]) <<< 1) + SQUARE_SUM_W'(32);
      u_re[pol] <= U_W'(square_re >>> 6);
      u_im[pol] <= U_W'(square_im >>> 6);

      u_rr[pol] <= V_PROD_W'(u_re[pol] * u_re[pol]);
      u_ii[pol] <= V_PROD_W'(u_im[pol] * u_im[pol]);
      u_ri[pol] <= V_PROD_W'(u_re[pol] * u_im[pol]);

      fourth_re = FOURTH_SUM_W'(u_rr[pol]) - FOURTH_SUM_W'(u_ii[pol]) + FOURTH_SUM_W'(128);
      fourth_im = (FOURTH_SUM_W'(u_ri[pol]) <<< 1) + FOURTH_SUM_W'(128);
      v_re[pol] <= V_W'(fourth_re >>> 8);
      v_im[pol] <= V_W'(fourth_im >>> 8);
    end
  end

  // cross term of Y against X
  logic signed [C_PROD_W-1:0] c_rr;
  logic signed [C_PROD_W-1:0] c_ii;
  logic signed [C_PROD_W-1:0] c_ir;
  logic signed [C_PROD_W-1:0] c_ri;
  logic signed [C_W-1:0] c_re;
  logic signed [C_W-1:0] c_im;

  always_ff @(posedge clk) begin
    logic signed [CROSS_SUM_W-1:0] sum_re;
    logic signed [CROSS_SUM_W-1:0] sum_im;
    c_rr <= C_PROD_W'(v_re[POL_Y] * v_re[POL_X]);
    c_ii <= C_PROD_W'(v_im[POL_Y] * v_im[POL_X]);
    c_ir <= C_PROD_W'(v_im[POL_Y] * v_re[POL_X]);
    c_ri <= C_PROD_W'(v_re[POL_Y] * v_im[POL_X]);
    sum_re = CROSS_SUM_W'(c_rr) + CROSS_SUM_W'(c_ii) + CROSS_SUM_W'(128);
    sum_im = CROSS_SUM_W'(c_ir) - CROSS_SUM_W'(c_ri) + CROSS_SUM_W'(128);
    c_re <= C_W'(sum_re >>> 8);
    c_im <= C_W'(sum_im >>> 8);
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
  logic signed [ADAPT_CROSS_W-1:0] cross_sum_re;
  logic signed [ADAPT_CROSS_W-1:0] cross_sum_im;
  logic [ADAPT_DISP_W-1:0] dispersion_total;
  logic [TALLY_W-1:0] count_total;
  logic signed [ADAPT_CROSS_W-1:0] cross_total_re;
  logic signed [ADAPT_CROSS_W-1:0] cross_total_im;
  logic contribution;

  assign contribution = valid_pipe[DEPTH-1];
  assign dispersion_total = dispersion + (contribution ? ADAPT_DISP_W'(deviation_sum) : '0);
  assign count_total = count + TALLY_W'(contribution);
  assign cross_total_re = cross_sum_re + (contribution ? ADAPT_CROSS_W'(c_re) : '0);
  assign cross_total_im = cross_sum_im + (contribution ? ADAPT_CROSS_W'(c_im) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispersion <= '0;
      count <= '0;
      cross_sum_re <= '0;
      cross_sum_im <= '0;
      cross_re <= '0;
      cross_im <= '0;
    end else if (boundary) begin
      dispersion <= '0;
      count <= '0;
      cross_sum_re <= '0;
      cross_sum_im <= '0;
      cross_re <= cross_total_re;
      cross_im <= cross_total_im;
    end else begin
      dispersion <= dispersion_total;
      count <= count_total;
      cross_sum_re <= cross_total_re;
      cross_sum_im <= cross_total_im;
    end
  end

  assign settled = count_total == TALLY_W'(ADAPT_INTERVAL) &&
      (dispersion_total >> ADAPT_DISP_SHIFT) < ADAPT_DISP_W'(cma_threshold);

endmodule
