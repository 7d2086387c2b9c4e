module mh_fo_derotator
  import mh_pkg::*;
(
    input logic clk,

    input sym_pair_t in_data,
    input phasor_t [NUM_LANES-1:0] phasor,

    output sym_pair_t out_data
);

  localparam int PROD_W = SYM_W + PHASOR_W;
  localparam int SUM_W = PROD_W + 1;

  logic signed [PROD_W-1:0] re_cos[NUM_POL][NUM_LANES];
  logic signed [PROD_W-1:0] im_sin[NUM_POL][NUM_LANES];
  logic signed [PROD_W-1:0] im_cos[NUM_POL][NUM_LANES];
  logic signed [PROD_W-1:0] re_sin[NUM_POL][NUM_LANES];

  // products
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        re_cos[pol][lane] <= PROD_W'(in_data[pol][lane].re * phasor[lane].re);
        im_sin[pol][lane] <= PROD_W'(in_data[pol][lane].im * phasor[lane].im);
        im_cos[pol][lane] <= PROD_W'(in_data[pol][lane].im * phasor[lane].re);
        re_sin[pol][lane] <= PROD_W'(in_data[pol][lane].re * phasor[lane].im);
      end
    end
  end

  // sum, round and saturate
  logic signed [SUM_W-1:0] sum_re[NUM_POL][NUM_LANES];
  logic signed [SUM_W-1:0] sum_im[NUM_POL][NUM_LANES];

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        sum_re[pol][lane] = SUM_W'(re_cos[pol][lane]) + SUM_W'(im_sin[pol][lane]) +
            SUM_W'(1 << (PHASOR_FRAC - 1));
        sum_im[pol][lane] = SUM_W'(im_cos[pol][lane]) - SUM_W'(re_sin[pol][lane]) +
            SUM_W'(1 << (PHASOR_FRAC - 1));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        out_data[pol][lane].re <= sat_sym(32'(sum_re[pol][lane] >>> PHASOR_FRAC));
        out_data[pol][lane].im <= sat_sym(32'(sum_im[pol][lane] >>> PHASOR_FRAC));
      end
    end
  end

endmodule
