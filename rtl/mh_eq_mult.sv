module mh_eq_mult
  import mh_pkg::*;
(
    input logic clk,

    input sample_t                  sample,
    input logic signed [SAMPLE_W:0] sample_sum,
    input logic signed [COEF_W-1:0] coef_re,
    input coef_pair_t               pair,

    // For sample a + jb and coefficient c + jd, k1 = c(a + b), k2 = a(d - c) and k3 = b(c + d).
    // The product is (k1 - k3) + j(k1 + k2), so three multipliers replace four.
    output logic signed [EQ_PROD_W:0] product_k1,
    output logic signed [EQ_PROD_W:0] product_k2,
    output logic signed [EQ_PROD_W:0] product_k3
);

  always_ff @(posedge clk) begin
    product_k1 <= (EQ_PROD_W + 1)'(coef_re) * (EQ_PROD_W + 1)'(sample_sum);
    product_k2 <= (EQ_PROD_W + 1)'(sample.re) * (EQ_PROD_W + 1)'(pair.diff);
    product_k3 <= (EQ_PROD_W + 1)'(sample.im) * (EQ_PROD_W + 1)'(pair.sum);
  end

endmodule
