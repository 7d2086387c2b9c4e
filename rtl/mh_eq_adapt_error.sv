module mh_eq_adapt_error
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 y_valid,
    input sym_t   [NUM_POL-1:0] y,
    input sym_t   [NUM_POL-1:0] z,
    input phase_t               z_phase,
    input logic   [INDEX_W-1:0] index,

    input logic [MODE_W-1:0] mode,
    input logic              locked,
    input logic [      15:0] cma_radius,
    input logic [GAIN_W-1:0] mu_cma,
    input logic [GAIN_W-1:0] mu_dd,
    input logic [GAIN_W-1:0] leak_shift,

    output logic                                     update,
    output logic [NUM_POL-1:0][1:0][ADAPT_ERR_W-1:0] error,
    output logic [ GAIN_W-1:0]                       mu,
    output logic [ GAIN_W-1:0]                       leak
);

  import mh_phasor_table_pkg::PHASOR_COS;

  localparam int Y_DEPTH = 15;
  localparam int Z_DEPTH = 11;
  localparam int Y_CMA = 11;
  localparam int Y_CMA_PRODUCT = 13;
  localparam int Y_ERROR = 14;
  localparam int PROD_W = SYM_W + PHASOR_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int SQUARE_W = 2 * SYM_W;
  localparam int DIFF_W = SQUARE_W + 2;
  localparam int DISTANCE_W = DIFF_W - ADAPT_CMA_SHIFT;
  localparam int CMA_PROD_W = SYM_W + DISTANCE_W;
  localparam int BACK_W = PHASOR_W + 4;
  localparam int RE = 0;
  localparam int IM = 1;

  function automatic phasor_t table_phasor(input phase_t phase);
    logic [PHASOR_ROM_W-1:0] offset;
    logic signed [PHASOR_W-1:0] cos_value;
    logic signed [PHASOR_W-1:0] sin_value;
    offset = phase[PHASOR_ROM_W-1:0];
    cos_value = PHASOR_W'(PHASOR_COS[offset]);
    sin_value = PHASOR_W'(PHASOR_COS[~offset]);
    unique case (phase[PHASE_W-1-:2])
      2'd0: return '{re: cos_value, im: sin_value};
      2'd1: return '{re: -sin_value, im: cos_value};
      2'd2: return '{re: -cos_value, im: -sin_value};
      default: return '{re: sin_value, im: -cos_value};
    endcase
  endfunction

  function automatic logic signed [2:0] level_value(input logic [1:0] level);
    return 3'(signed'({1'b0, level, 1'b0}) - 4'sd3);
  endfunction

  function automatic logic signed [ADAPT_ERR_W-1:0] sat_error(
      input logic signed [CMA_PROD_W-1:0] value);
    if (value > (2 ** (ADAPT_ERR_W - 1)) - 1) return ADAPT_ERR_W'((2 ** (ADAPT_ERR_W - 1)) - 1);
    if (value < -(2 ** (ADAPT_ERR_W - 1))) return ADAPT_ERR_W'(-(2 ** (ADAPT_ERR_W - 1)));
    return value[ADAPT_ERR_W-1:0];
  endfunction

  logic [Y_DEPTH-1:0] valid_pipe;
  sym_t [Y_DEPTH-1:0][NUM_POL-1:0] y_pipe;
  sym_t [Z_DEPTH-1:0][NUM_POL-1:0] z_pipe;
  phase_t [Z_DEPTH-1:0] phase_pipe;

  // lane-0 symbols until the index is ready
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[Y_DEPTH-2:0], y_valid};
    end
  end

  always_ff @(posedge clk) begin
    y_pipe <= {y_pipe[Y_DEPTH-2:0], y};
    z_pipe <= {z_pipe[Z_DEPTH-2:0], z};
    phase_pipe <= {phase_pipe[Z_DEPTH-2:0], z_phase};
  end

  // rotation by the test phase of the block
  phase_t theta;
  phasor_t test_phasor;
  phasor_t back_phasor;
  phasor_t back_phasor_q;
  logic signed [PROD_W-1:0] re_cos[NUM_POL];
  logic signed [PROD_W-1:0] im_sin[NUM_POL];
  logic signed [PROD_W-1:0] im_cos[NUM_POL];
  logic signed [PROD_W-1:0] re_sin[NUM_POL];

  assign theta = phase_t'((32'(index) - (NUM_TEST_PHASES / 2)) * TEST_PHASE_STEP);
  assign test_phasor = table_phasor(theta);

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      re_cos[pol] <= PROD_W'(z_pipe[Z_DEPTH-1][pol].re * test_phasor.re);
      im_sin[pol] <= PROD_W'(z_pipe[Z_DEPTH-1][pol].im * test_phasor.im);
      im_cos[pol] <= PROD_W'(z_pipe[Z_DEPTH-1][pol].im * test_phasor.re);
      re_sin[pol] <= PROD_W'(z_pipe[Z_DEPTH-1][pol].re * test_phasor.im);
    end
  end

  mh_phasor u_back_phasor (
      .clk   (clk),
      .phase (theta + phase_pipe[Z_DEPTH-1]),
      .phasor(back_phasor)
  );

  // decisions
  logic [NUM_POL-1:0][1:0][1:0] level;

  always_ff @(posedge clk) begin
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      sum_re = SUM_W'(re_cos[pol]) + SUM_W'(im_sin[pol]) + SUM_W'(1 << (PHASOR_FRAC - 1));
      sum_im = SUM_W'(im_cos[pol]) - SUM_W'(re_sin[pol]) + SUM_W'(1 << (PHASOR_FRAC - 1));
      level[pol][RE] <= qam_level(ROT_W'(sum_re >>> PHASOR_FRAC));
      level[pol][IM] <= qam_level(ROT_W'(sum_im >>> PHASOR_FRAC));
    end
    back_phasor_q <= back_phasor;
  end

  // decision rotated back, minus y
  logic signed [ADAPT_ERR_W-1:0] dd_error[NUM_POL][2];

  always_comb begin
    logic signed [BACK_W-1:0] back_re;
    logic signed [BACK_W-1:0] back_im;
    logic signed [2:0] a;
    logic signed [2:0] b;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      a = level_value(level[pol][RE]);
      b = level_value(level[pol][IM]);
      back_re = BACK_W'(a * back_phasor_q.re) - BACK_W'(b * back_phasor_q.im) + BACK_W'(8);
      back_im = BACK_W'(a * back_phasor_q.im) + BACK_W'(b * back_phasor_q.re) + BACK_W'(8);
      dd_error[pol][RE] = ADAPT_ERR_W'(back_re >>> 4) - ADAPT_ERR_W'(y_pipe[Y_ERROR][pol].re);
      dd_error[pol][IM] = ADAPT_ERR_W'(back_im >>> 4) - ADAPT_ERR_W'(y_pipe[Y_ERROR][pol].im);
    end
  end

  // constant-modulus error
  logic signed [SQUARE_W-1:0] square_re[NUM_POL];
  logic signed [SQUARE_W-1:0] square_im[NUM_POL];
  logic signed [DISTANCE_W-1:0] distance[NUM_POL];
  logic signed [CMA_PROD_W-1:0] cma_re[NUM_POL];
  logic signed [CMA_PROD_W-1:0] cma_im[NUM_POL];
  logic signed [ADAPT_ERR_W-1:0] cma_error[NUM_POL][2];

  always_ff @(posedge clk) begin
    logic signed [DIFF_W-1:0] difference;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      square_re[pol] <= SQUARE_W'(y_pipe[Y_CMA][pol].re * y_pipe[Y_CMA][pol].re);
      square_im[pol] <= SQUARE_W'(y_pipe[Y_CMA][pol].im * y_pipe[Y_CMA][pol].im);
      difference = (DIFF_W'(cma_radius) <<< 6) - DIFF_W'(square_re[pol]) - DIFF_W'(square_im[pol]);
      distance[pol] <= DISTANCE_W'(difference >>> ADAPT_CMA_SHIFT);
      cma_re[pol]   <= CMA_PROD_W'(y_pipe[Y_CMA_PRODUCT][pol].re * distance[pol]);
      cma_im[pol]   <= CMA_PROD_W'(y_pipe[Y_CMA_PRODUCT][pol].im * distance[pol]);
    end
  end

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      cma_error[pol][RE] =
          sat_error((cma_re[pol] + CMA_PROD_W'(1 << (ADAPT_CMA_ROUND - 1))) >>> ADAPT_CMA_ROUND);
      cma_error[pol][IM] =
          sat_error((cma_im[pol] + CMA_PROD_W'(1 << (ADAPT_CMA_ROUND - 1))) >>> ADAPT_CMA_ROUND);
    end
  end

  // error, step and leakage chosen by the mode in use, and no decisions without frequency lock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update <= 1'b0;
    end else begin
      update <= valid_pipe[Y_ERROR] && (mode == MODE_CMA || (mode == MODE_DD && locked));
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int part = 0; part < 2; part++) begin
        error[pol][part] <= mode == MODE_CMA ? cma_error[pol][part] : dd_error[pol][part];
      end
    end
    mu   <= mode == MODE_CMA ? mu_cma : mu_dd;
    leak <= leak_shift;
  end

endmodule
