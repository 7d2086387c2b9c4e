module mh_eq_adapt_degen
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    input coef_set_t [NUM_SC-1:0] coef,
    input logic [$clog2(ADAPT_INTERVAL)-1:0] interval_count,
    input logic [11:0] threshold,

    output logic       result_valid,
    output logic [2:0] result_sc,
    output logic       degenerate
);

  localparam int SUM_W = COEF_W + 3;
  localparam int M_W = SUM_W - DEGEN_SUM_SHIFT;
  localparam int PROD_W = 2 * M_W;
  localparam int DET_W = PROD_W + 2;
  localparam int NORM_W = PROD_W + 1;
  localparam int SQUARE_W = 2 * DET_W + 1;
  localparam int HALF_SQUARE_W = SQUARE_W - 1;
  localparam int NORM_PROD_W = 2 * NORM_W;
  localparam int SPLIT = NORM_W;
  localparam int T_W = 12;
  localparam int T2_W = 2 * T_W;
  localparam int PART_W = T2_W + SPLIT;
  localparam int RHS_W = T2_W + NORM_PROD_W;
  localparam int LHS_SHIFT = 2 * T_W;
  localparam int COMPARE_W = SQUARE_W + LHS_SHIFT + 1;

  typedef struct packed {
    logic signed [M_W-1:0] re;
    logic signed [M_W-1:0] im;
  } sum_t;

  logic [DEGEN_PIPE-1:0] valid_pipe;
  logic [DEGEN_PIPE-1:0][2:0] sc_pipe;

  // subcarrier k is read in the clock of interval count k
  logic sample;
  assign sample = 32'(interval_count) < NUM_SC;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      sc_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[DEGEN_PIPE-2:0], sample};
      sc_pipe <= {sc_pipe[DEGEN_PIPE-2:0], 3'(interval_count)};
    end
  end

  // summed matrix
  sum_t [NUM_ROWS-1:0] m;
  logic [T_W-1:0] threshold_q;

  always_ff @(posedge clk) begin
    coef_set_t set;
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    set = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (32'(interval_count) == sc) set = coef[sc];
    end
    for (int row = 0; row < NUM_ROWS; row++) begin
      sum_re = '0;
      sum_im = '0;
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        sum_re += SUM_W'(set[row][tap].re);
        sum_im += SUM_W'(set[row][tap].im);
      end
      m[row].re <= M_W'(sum_re >>> DEGEN_SUM_SHIFT);
      m[row].im <= M_W'(sum_im >>> DEGEN_SUM_SHIFT);
    end
    threshold_q <= threshold;
  end

  // products
  logic signed [PROD_W-1:0] main_rr;
  logic signed [PROD_W-1:0] main_ii;
  logic signed [PROD_W-1:0] main_ri;
  logic signed [PROD_W-1:0] main_ir;
  logic signed [PROD_W-1:0] cross_rr;
  logic signed [PROD_W-1:0] cross_ii;
  logic signed [PROD_W-1:0] cross_ri;
  logic signed [PROD_W-1:0] cross_ir;
  logic [PROD_W-1:0] square[NUM_ROWS][2];
  logic [T2_W-1:0] threshold_square;

  always_ff @(posedge clk) begin
    main_rr  <= PROD_W'(m[ROW_XX].re * m[ROW_YY].re);
    main_ii  <= PROD_W'(m[ROW_XX].im * m[ROW_YY].im);
    main_ri  <= PROD_W'(m[ROW_XX].re * m[ROW_YY].im);
    main_ir  <= PROD_W'(m[ROW_XX].im * m[ROW_YY].re);
    cross_rr <= PROD_W'(m[ROW_XY].re * m[ROW_YX].re);
    cross_ii <= PROD_W'(m[ROW_XY].im * m[ROW_YX].im);
    cross_ri <= PROD_W'(m[ROW_XY].re * m[ROW_YX].im);
    cross_ir <= PROD_W'(m[ROW_XY].im * m[ROW_YX].re);
    for (int row = 0; row < NUM_ROWS; row++) begin
      square[row][0] <= PROD_W'(m[row].re * m[row].re);
      square[row][1] <= PROD_W'(m[row].im * m[row].im);
    end
    threshold_square <= T2_W'(threshold_q * threshold_q);
  end

  // determinant and row norms
  logic signed [DET_W-1:0] det_re;
  logic signed [DET_W-1:0] det_im;
  logic [NORM_W-1:0] norm_x;
  logic [NORM_W-1:0] norm_y;
  logic [T2_W-1:0] threshold_square_q;

  always_ff @(posedge clk) begin
    det_re <= DET_W'(main_rr) - DET_W'(main_ii) - DET_W'(cross_rr) + DET_W'(cross_ii);
    det_im <= DET_W'(main_ri) + DET_W'(main_ir) - DET_W'(cross_ri) - DET_W'(cross_ir);
    norm_x <= NORM_W'(square[ROW_XX][0]) + NORM_W'(square[ROW_XX][1]) +
        NORM_W'(square[ROW_XY][0]) + NORM_W'(square[ROW_XY][1]);
    norm_y <= NORM_W'(square[ROW_YX][0]) + NORM_W'(square[ROW_YX][1]) +
        NORM_W'(square[ROW_YY][0]) + NORM_W'(square[ROW_YY][1]);
    threshold_square_q <= threshold_square;
  end

  // squares of the determinant and the norm product
  logic [HALF_SQUARE_W-1:0] det_re_square;
  logic [HALF_SQUARE_W-1:0] det_im_square;
  logic [NORM_PROD_W-1:0] norm_product;
  logic [T2_W-1:0] threshold_square_qq;

  always_ff @(posedge clk) begin
    det_re_square <= HALF_SQUARE_W'(det_re * det_re);
    det_im_square <= HALF_SQUARE_W'(det_im * det_im);
    norm_product <= NORM_PROD_W'(norm_x) * NORM_PROD_W'(norm_y);
    threshold_square_qq <= threshold_square_q;
  end

  // The threshold product is split in two halves to keep each multiply near 24 by 19 bits.
  logic [SQUARE_W-1:0] det_square;
  logic [  PART_W-1:0] part_low;
  logic [  PART_W-1:0] part_high;

  always_ff @(posedge clk) begin
    det_square <= SQUARE_W'(det_re_square) + SQUARE_W'(det_im_square);
    part_low   <= PART_W'(threshold_square_qq) * PART_W'(norm_product[SPLIT-1:0]);
    part_high  <= PART_W'(threshold_square_qq) * PART_W'(norm_product[NORM_PROD_W-1:SPLIT]);
  end

  logic [SQUARE_W-1:0] det_square_q;
  logic [RHS_W-1:0] bound;

  always_ff @(posedge clk) begin
    det_square_q <= det_square;
    bound <= (RHS_W'(part_high) << SPLIT) + RHS_W'(part_low);
  end

  // comparison on squares
  always_ff @(posedge clk) begin
    degenerate <= (COMPARE_W'(det_square_q) << LHS_SHIFT) < COMPARE_W'(bound);
  end

  assign result_valid = valid_pipe[DEGEN_PIPE-1];
  assign result_sc = sc_pipe[DEGEN_PIPE-1];

endmodule
