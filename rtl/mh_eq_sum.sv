module mh_eq_sum
  import mh_pkg::*;
(
    input logic clk,

    input logic signed [EQ_PROD_W:0] product_k1[NUM_POL][NUM_TAPS],
    input logic signed [EQ_PROD_W:0] product_k2[NUM_POL][NUM_TAPS],
    input logic signed [EQ_PROD_W:0] product_k3[NUM_POL][NUM_TAPS],

    output sym_t symbol
);

  localparam int NUM_TERMS = NUM_POL * NUM_TAPS;
  localparam int NUM_PAIRS = NUM_TERMS / 2;
  localparam int NUM_HALVES = 2;
  localparam int TERM_W = EQ_PROD_W + 1;
  localparam int PAIR_W = EQ_PROD_W + 2;
  localparam logic signed [EQ_ACC_W-1:0] ROUND_HALF = EQ_ACC_W'(1 << (COEF_FRAC - 1));

  // the second stage adds four pairs per half, with the rounding constant in the free slot
  if (NUM_TERMS != 2 * NUM_PAIRS || NUM_PAIRS + 1 != 4 * NUM_HALVES) begin : g_tree_check
    $error("mh_eq_sum: adder tree is laid out for 7 taps");
  end

  logic signed [TERM_W-1:0] term_re[NUM_TERMS];
  logic signed [TERM_W-1:0] term_im[NUM_TERMS];
  logic signed [PAIR_W-1:0] pair_re[NUM_PAIRS];
  logic signed [PAIR_W-1:0] pair_im[NUM_PAIRS];
  logic signed [EQ_ACC_W-1:0] slot_re[NUM_PAIRS+1];
  logic signed [EQ_ACC_W-1:0] slot_im[NUM_PAIRS+1];
  logic signed [EQ_ACC_W-1:0] half_re[NUM_HALVES];
  logic signed [EQ_ACC_W-1:0] half_im[NUM_HALVES];
  logic signed [EQ_ACC_W-1:0] acc_re;
  logic signed [EQ_ACC_W-1:0] acc_im;
  logic signed [EQ_ACC_W-COEF_FRAC-1:0] rounded_re;
  logic signed [EQ_ACC_W-COEF_FRAC-1:0] rounded_im;

  // complex products and pairs
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        term_re[pol*NUM_TAPS+tap] = TERM_W'(product_k1[pol][tap]) - TERM_W'(product_k3[pol][tap]);
        term_im[pol*NUM_TAPS+tap] = TERM_W'(product_k1[pol][tap]) + TERM_W'(product_k2[pol][tap]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      pair_re[pair] <= PAIR_W'(term_re[2*pair]) + PAIR_W'(term_re[2*pair+1]);
      pair_im[pair] <= PAIR_W'(term_im[2*pair]) + PAIR_W'(term_im[2*pair+1]);
    end
  end

  // halves
  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      slot_re[pair] = EQ_ACC_W'(pair_re[pair]);
      slot_im[pair] = EQ_ACC_W'(pair_im[pair]);
    end
    slot_re[NUM_PAIRS] = ROUND_HALF;
    slot_im[NUM_PAIRS] = ROUND_HALF;
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < NUM_HALVES; half++) begin
      half_re[half] <= (slot_re[4*half] + slot_re[4*half+1]) + (slot_re[4*half+2] + slot_re[4*half+3]);
      half_im[half] <= (slot_im[4*half] + slot_im[4*half+1]) + (slot_im[4*half+2] + slot_im[4*half+3]);
    end
  end

  // final add, shift and saturation
  always_comb begin
    acc_re = half_re[0] + half_re[1];
    acc_im = half_im[0] + half_im[1];
    rounded_re = (EQ_ACC_W - COEF_FRAC)'(acc_re >>> COEF_FRAC);
    rounded_im = (EQ_ACC_W - COEF_FRAC)'(acc_im >>> COEF_FRAC);
  end

  always_ff @(posedge clk) begin
    symbol.re <= sat_sym(32'(rounded_re));
    symbol.im <= sat_sym(32'(rounded_im));
  end

endmodule
