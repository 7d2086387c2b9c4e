module mh_eq_mult
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input sample_t sample,
    input coef_t   coef,

    // coefficient part first: product_ri is coef.re times sample.im
    output logic signed [EQ_PROD_W-1:0] product_rr,
    output logic signed [EQ_PROD_W-1:0] product_ii,
    output logic signed [EQ_PROD_W-1:0] product_ri,
    output logic signed [EQ_PROD_W-1:0] product_ir
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_rr <= '0;
      product_ii <= '0;
      product_ri <= '0;
      product_ir <= '0;
    end else begin
      product_rr <= EQ_PROD_W'(coef.re) * EQ_PROD_W'(sample.re);
      product_ii <= EQ_PROD_W'(coef.im) * EQ_PROD_W'(sample.im);
      product_ri <= EQ_PROD_W'(coef.re) * EQ_PROD_W'(sample.im);
      product_ir <= EQ_PROD_W'(coef.im) * EQ_PROD_W'(sample.re);
    end
  end

endmodule
