module mh_fo_detector
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      [NUM_LANES-1:0] in_valid,
    input sym_pair_t                 in_data,
    input logic                      long_lag,

    output logic                        out_valid,
    output logic signed [FD_TERM_W+2:0] out_re,
    output logic signed [FD_TERM_W+2:0] out_im
);

  localparam int SHIFTED_W = SYM_W + 1 - FD_SYM_SHIFT;
  localparam logic signed [SHIFTED_W-1:0] SYM_MAX = SHIFTED_W'((1 << (FD_SYM_W - 1)) - 1);
  localparam int DIFF_W = 2 * FD_SYM_W;
  localparam int DIFF1_W = DIFF_W - FD_DIFF_SHIFT;
  localparam int SQ_W = 2 * DIFF1_W;
  localparam int SQ1_W = SQ_W - FD_SQ_SHIFT;
  localparam int QUAD_W = 2 * SQ1_W + 1;
  localparam int PART_W = FD_TERM_W + 3;

  typedef struct packed {
    logic signed [FD_SYM_W-1:0] re;
    logic signed [FD_SYM_W-1:0] im;
  } qsym_t;

  function automatic logic signed [FD_SYM_W-1:0] quantize(input logic signed [SYM_W-1:0] value);
    logic signed [SYM_W:0] rounded;
    logic signed [SHIFTED_W-1:0] shifted;
    rounded = (SYM_W + 1)'(value) + (SYM_W + 1)'(1 << (FD_SYM_SHIFT - 1));
    shifted = SHIFTED_W'(rounded >>> FD_SYM_SHIFT);
    if (shifted > SYM_MAX) return FD_SYM_W'(SYM_MAX);
    if (shifted < -SYM_MAX) return FD_SYM_W'(-SYM_MAX);
    return FD_SYM_W'(shifted);
  endfunction

  qsym_t [NUM_POL-1:0][NUM_LANES-1:0] quant;
  qsym_t [NUM_POL-1:0][NUM_LANES-1:0] prev_quant;
  logic prev_valid;
  logic lag_word;

  logic signed [DIFF1_W-1:0] diff_re[NUM_POL][NUM_LANES];
  logic signed [DIFF1_W-1:0] diff_im[NUM_POL][NUM_LANES];
  logic signed [SQ1_W-1:0] square_re[NUM_POL][NUM_LANES];
  logic signed [SQ1_W-1:0] square_im[NUM_POL][NUM_LANES];
  logic signed [FD_TERM_W-1:0] term_re[NUM_POL][NUM_LANES];
  logic signed [FD_TERM_W-1:0] term_im[NUM_POL][NUM_LANES];
  logic [NUM_LANES-1:0] pair_valid;
  logic [NUM_LANES-1:0] diff_valid;
  logic [NUM_LANES-1:0] square_valid;
  logic [NUM_LANES-1:0] term_valid;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        quant[pol][lane].re = quantize(in_data[pol][lane].re);
        quant[pol][lane].im = quantize(in_data[pol][lane].im);
      end
    end
    if (lag_word) pair_valid = in_valid & {NUM_LANES{prev_valid}};
    else pair_valid = in_valid & {in_valid[NUM_LANES-2:0], prev_valid};
  end

  // Term valids follow the data through every stage. prev_quant is not cleared, because lane 0 of
  // the first word after reset pairs with it only when prev_valid, which is.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      lag_word <= 1'b0;
      diff_valid <= '0;
      square_valid <= '0;
      term_valid <= '0;
      out_valid <= 1'b0;
    end else begin
      prev_valid <= in_valid[NUM_LANES-1];
      lag_word <= long_lag;
      diff_valid <= pair_valid;
      square_valid <= diff_valid;
      term_valid <= square_valid;
      out_valid <= |term_valid;
    end
  end

  // differential product with the previous symbol, or with the same lane of the previous word
  always_ff @(posedge clk) begin
    prev_quant <= quant;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        qsym_t cur;
        qsym_t prev;
        logic signed [DIFF_W-1:0] prod_re;
        logic signed [DIFF_W-1:0] prod_im;
        cur = quant[pol][lane];
        if (lag_word) prev = prev_quant[pol][lane];
        else if (lane == 0) prev = prev_quant[pol][NUM_LANES-1];
        else prev = quant[pol][lane-1];
        prod_re = DIFF_W'(cur.re * prev.re + cur.im * prev.im + (1 << (FD_DIFF_SHIFT - 1)));
        prod_im = DIFF_W'(cur.im * prev.re - cur.re * prev.im + (1 << (FD_DIFF_SHIFT - 1)));
        diff_re[pol][lane] <= DIFF1_W'(prod_re >>> FD_DIFF_SHIFT);
        diff_im[pol][lane] <= DIFF1_W'(prod_im >>> FD_DIFF_SHIFT);
      end
    end
  end

  // first squaring
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic signed [SQ_W-1:0] sq_re;
        logic signed [SQ_W-1:0] sq_im;
        sq_re = SQ_W'(diff_re[pol][lane] * diff_re[pol][lane] - diff_im[pol][lane] * diff_im[pol][lane] +
                      (1 << (FD_SQ_SHIFT - 1)));
        sq_im = (SQ_W'(diff_re[pol][lane] * diff_im[pol][lane]) <<< 1) + SQ_W'(1 << (FD_SQ_SHIFT - 1));
        square_re[pol][lane] <= SQ1_W'(sq_re >>> FD_SQ_SHIFT);
        square_im[pol][lane] <= SQ1_W'(sq_im >>> FD_SQ_SHIFT);
      end
    end
  end

  // second squaring
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic signed [QUAD_W-1:0] quad_re;
        logic signed [QUAD_W-1:0] quad_im;
        quad_re = QUAD_W'(square_re[pol][lane] * square_re[pol][lane] -
                          square_im[pol][lane] * square_im[pol][lane] + (1 << (FD_QUAD_SHIFT - 1)));
        quad_im = (QUAD_W'(square_re[pol][lane] * square_im[pol][lane]) <<< 1) +
            QUAD_W'(1 << (FD_QUAD_SHIFT - 1));
        term_re[pol][lane] <= FD_TERM_W'(quad_re >>> FD_QUAD_SHIFT);
        term_im[pol][lane] <= FD_TERM_W'(quad_im >>> FD_QUAD_SHIFT);
      end
    end
  end

  // subcarrier sum of valid terms
  always_ff @(posedge clk) begin
    logic signed [PART_W-1:0] sum_re;
    logic signed [PART_W-1:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (term_valid[lane]) begin
          sum_re = sum_re + PART_W'(term_re[pol][lane]);
          sum_im = sum_im + PART_W'(term_im[pol][lane]);
        end
      end
    end
    out_re <= sum_re;
    out_im <= sum_im;
  end

endmodule
