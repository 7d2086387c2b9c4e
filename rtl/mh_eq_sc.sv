module mh_eq_sc
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           in_valid,
    input logic           [NUM_LANES-1:0] in_pilot,
    input sample_pair_t                   in_samples,
    input coef_set_t                      coef,
    input coef_pair_set_t                 pair,

    output logic                      out_valid,
    output logic      [NUM_LANES-1:0] out_pilot,
    output sym_pair_t                 out_data
);

  localparam int LOOK_BACK = NUM_TAPS - 1 - CENTER_TAP;
  localparam int LOOK_AHEAD = 2 * (NUM_LANES - 1) + CENTER_TAP - (SAMPLES_PER_WORD - 1);
  localparam int WINDOW_LEN = LOOK_BACK + SAMPLES_PER_WORD + LOOK_AHEAD;
  localparam int ROW[NUM_POL][NUM_POL] = '{'{ROW_XX, ROW_XY}, '{ROW_YX, ROW_YY}};

  typedef logic signed [SAMPLE_W:0] sample_sum_t;

  sample_pair_t input_word;
  sample_pair_t current_word;
  sample_t [NUM_POL-1:0][LOOK_BACK-1:0] previous_tail;
  sample_sum_t [NUM_POL-1:0][SAMPLES_PER_WORD-1:0] input_sum;
  sample_sum_t [NUM_POL-1:0][SAMPLES_PER_WORD-1:0] current_sum;
  sample_sum_t [NUM_POL-1:0][LOOK_BACK-1:0] previous_tail_sum;
  sample_t window[NUM_POL][WINDOW_LEN];
  sample_sum_t window_sum[NUM_POL][WINDOW_LEN];

  logic [LAT_EQ-1:0] valid_pipe;
  logic [LAT_EQ-1:0][NUM_LANES-1:0] pilot_pipe;

  // Input register, look-ahead and tail of the previous word. Each sample's re + im is formed
  // once at the input and travels beside it, so the multiply stage has no adder in front.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_word <= '0;
      current_word <= '0;
      previous_tail <= '0;
      input_sum <= '0;
      current_sum <= '0;
      previous_tail_sum <= '0;
    end else begin
      input_word   <= in_valid ? in_samples : '0;
      current_word <= input_word;
      current_sum  <= input_sum;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int index = 0; index < SAMPLES_PER_WORD; index++) begin
          input_sum[pol][index] <= in_valid ? (SAMPLE_W + 1)'(in_samples[pol][index].re) +
              (SAMPLE_W + 1)'(in_samples[pol][index].im) : '0;
        end
        for (int index = 0; index < LOOK_BACK; index++) begin
          previous_tail[pol][index] <= current_word[pol][SAMPLES_PER_WORD-LOOK_BACK+index];
          previous_tail_sum[pol][index] <= current_sum[pol][SAMPLES_PER_WORD-LOOK_BACK+index];
        end
      end
    end
  end

  // sample window of the word being multiplied, oldest sample first
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int index = 0; index < LOOK_BACK; index++) begin
        window[pol][index] = previous_tail[pol][index];
        window_sum[pol][index] = previous_tail_sum[pol][index];
      end
      for (int index = 0; index < SAMPLES_PER_WORD; index++) begin
        window[pol][LOOK_BACK+index] = current_word[pol][index];
        window_sum[pol][LOOK_BACK+index] = current_sum[pol][index];
      end
      for (int index = 0; index < LOOK_AHEAD; index++) begin
        window[pol][LOOK_BACK+SAMPLES_PER_WORD+index] = input_word[pol][index];
        window_sum[pol][LOOK_BACK+SAMPLES_PER_WORD+index] = input_sum[pol][index];
      end
    end
  end

  // butterfly per lane and output polarization
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar out_pol = 0; out_pol < NUM_POL; out_pol++) begin : g_out
      logic signed [EQ_PROD_W:0] product_k1[NUM_POL][NUM_TAPS];
      logic signed [EQ_PROD_W:0] product_k2[NUM_POL][NUM_TAPS];
      logic signed [EQ_PROD_W:0] product_k3[NUM_POL][NUM_TAPS];

      for (genvar in_pol = 0; in_pol < NUM_POL; in_pol++) begin : g_in
        for (genvar tap = 0; tap < NUM_TAPS; tap++) begin : g_tap
          localparam int POSITION = LOOK_BACK + 2 * lane + CENTER_TAP - tap;

          mh_eq_mult u_mult (
              .clk       (clk),
              .sample    (window[in_pol][POSITION]),
              .sample_sum(window_sum[in_pol][POSITION]),
              .coef_re   (coef[ROW[out_pol][in_pol]][tap].re),
              .pair      (pair[ROW[out_pol][in_pol]][tap]),
              .product_k1(product_k1[in_pol][tap]),
              .product_k2(product_k2[in_pol][tap]),
              .product_k3(product_k3[in_pol][tap])
          );
        end
      end

      mh_eq_sum u_sum (
          .clk       (clk),
          .product_k1(product_k1),
          .product_k2(product_k2),
          .product_k3(product_k3),
          .symbol    (out_data[out_pol][lane])
      );
    end
  end

  // word valid and pilot strobe, the strobe also on an invalid word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      pilot_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LAT_EQ-2:0], in_valid};
      pilot_pipe <= {pilot_pipe[LAT_EQ-2:0], in_pilot};
    end
  end

  assign out_valid = valid_pipe[LAT_EQ-1];
  assign out_pilot = pilot_pipe[LAT_EQ-1];

endmodule
