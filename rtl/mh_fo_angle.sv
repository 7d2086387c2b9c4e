module mh_fo_angle
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       in_valid,
    input logic signed [FD_SUM_W-1:0] in_re,
    input logic signed [FD_SUM_W-1:0] in_im,

    // result of the last two iterations, unregistered
    output logic                      out_valid,
    output logic signed [ANGLE_W-1:0] out_angle
);

  localparam int VEC_W = FD_SUM_W + 2;
  localparam int STAGES = 3;
  localparam int EIGHTH_TURN = 8192;
  localparam int QUARTER_PLUS_EIGHTH = 24576;
  localparam logic signed [ANGLE_W-1:0] ATAN[CORDIC_ITER] = '{
      17'sd8192,
      17'sd4836,
      17'sd2555,
      17'sd1297,
      17'sd651,
      17'sd326,
      17'sd163,
      17'sd81
  };

  typedef struct packed {
    logic signed [VEC_W-1:0]   x;
    logic signed [VEC_W-1:0]   y;
    logic signed [ANGLE_W-1:0] angle;
  } vec_t;

  function automatic vec_t iterate(input vec_t value, input int step);
    vec_t result;
    if (!value.y[VEC_W-1]) begin
      result.x = value.x + (value.y >>> step);
      result.y = value.y - (value.x >>> step);
      result.angle = value.angle + ATAN[step];
    end else begin
      result.x = value.x - (value.y >>> step);
      result.y = value.y + (value.x >>> step);
      result.angle = value.angle - ATAN[step];
    end
    return result;
  endfunction

  vec_t [STAGES-1:0] stage;
  logic [STAGES-1:0] stage_valid;
  vec_t folded;

  // The quarter-turn fold and iteration 0 merge into one adder per component. Negating with an
  // inverted operand and a carry-in keeps the first clock to two adder levels.
  always_comb begin
    logic signed [VEC_W-1:0] x;
    logic signed [VEC_W-1:0] y;
    logic x_neg;
    logic y_neg;
    x = VEC_W'(in_re);
    y = VEC_W'(in_im);
    x_neg = x[VEC_W-1];
    y_neg = y[VEC_W-1];
    folded.x = (x ^ {VEC_W{x_neg}}) + (y ^ {VEC_W{y_neg}}) + VEC_W'(x_neg) + VEC_W'(y_neg);
    folded.y = (x ^ {VEC_W{!y_neg}}) + (y ^ {VEC_W{x_neg}}) + VEC_W'(!y_neg) + VEC_W'(x_neg);
    unique case ({
      x_neg, y_neg
    })
      2'b00:   folded.angle = ANGLE_W'(EIGHTH_TURN);
      2'b01:   folded.angle = -ANGLE_W'(EIGHTH_TURN);
      2'b10:   folded.angle = ANGLE_W'(QUARTER_PLUS_EIGHTH);
      default: folded.angle = -ANGLE_W'(QUARTER_PLUS_EIGHTH);
    endcase
  end

  // two iterations per clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage[0] <= iterate(folded, 1);
    for (int index = 1; index < STAGES; index++) begin
      stage[index] <= iterate(iterate(stage[index-1], 2 * index), 2 * index + 1);
    end
  end

  // last two iterations need only the sign of y
  always_comb begin
    logic signed [  VEC_W-1:0] y_last;
    logic signed [ANGLE_W-1:0] angle_last;
    if (!stage[STAGES-1].y[VEC_W-1]) begin
      y_last = stage[STAGES-1].y - (stage[STAGES-1].x >>> (CORDIC_ITER - 2));
      angle_last = stage[STAGES-1].angle + ATAN[CORDIC_ITER-2];
    end else begin
      y_last = stage[STAGES-1].y + (stage[STAGES-1].x >>> (CORDIC_ITER - 2));
      angle_last = stage[STAGES-1].angle - ATAN[CORDIC_ITER-2];
    end
    out_angle = y_last[VEC_W-1] ? angle_last - ATAN[CORDIC_ITER-1] : angle_last + ATAN[CORDIC_ITER-1];
    out_valid = stage_valid[STAGES-1];
  end

endmodule
