module mh_bps_rotate
  import mh_pkg::*;
#(
    parameter int PHASE_INDEX = 0
) (
    input logic clk,

    input sym_t symbol,

    output logic signed [ROT_W-1:0] rotated_re,
    output logic signed [ROT_W-1:0] rotated_im
);

  import mh_phasor_table_pkg::PHASOR_COS;

  localparam int DIGITS = PHASOR_W + 1;
  localparam int ACC_W = SYM_W + PHASOR_W + 1;

  // test phasor, by the same quadrant rule as the registered lookup
  function automatic phasor_t test_phasor(input int index);
    phase_t phase;
    logic [PHASOR_ROM_W-1:0] offset;
    logic signed [PHASOR_W-1:0] cos_value;
    logic signed [PHASOR_W-1:0] sin_value;
    phase = PHASE_W'((index - NUM_TEST_PHASES / 2) * TEST_PHASE_STEP);
    offset = phase[PHASOR_ROM_W-1:0];
    cos_value = PHASOR_W'(PHASOR_COS[offset]);
    sin_value = PHASOR_W'(PHASOR_COS[~offset]);
    case (phase[PHASE_W-1-:2])
      2'd0: return '{re: cos_value, im: sin_value};
      2'd1: return '{re: -sin_value, im: cos_value};
      2'd2: return '{re: -cos_value, im: -sin_value};
      default: return '{re: sin_value, im: -cos_value};
    endcase
  endfunction

  // canonical signed digits of a constant, positive or negative digits
  function automatic logic [DIGITS-1:0] csd_digits(input int value, input logic negative);
    logic [DIGITS-1:0] plus;
    logic [DIGITS-1:0] minus;
    int rest;
    plus  = '0;
    minus = '0;
    rest  = value < 0 ? -value : value;
    for (int k = 0; k < DIGITS; k++) begin
      if (rest % 4 == 1) begin
        plus[k] = 1'b1;
        rest = rest - 1;
      end else if (rest % 4 == 3) begin
        minus[k] = 1'b1;
        rest = rest + 1;
      end
      rest = rest / 2;
    end
    if (value < 0) return negative ? plus : minus;
    return negative ? minus : plus;
  endfunction

  localparam phasor_t PHASOR = test_phasor(PHASE_INDEX);
  localparam logic [DIGITS-1:0] COS_PLUS = csd_digits(int'(PHASOR.re), 1'b0);
  localparam logic [DIGITS-1:0] COS_MINUS = csd_digits(int'(PHASOR.re), 1'b1);
  localparam logic [DIGITS-1:0] SIN_PLUS = csd_digits(int'(PHASOR.im), 1'b0);
  localparam logic [DIGITS-1:0] SIN_MINUS = csd_digits(int'(PHASOR.im), 1'b1);
  localparam logic signed [ACC_W-1:0] ROUND_BIAS = ACC_W'(1 << (PHASOR_FRAC - 1));

  logic signed [ACC_W-1:0] symbol_re;
  logic signed [ACC_W-1:0] symbol_im;
  logic signed [ACC_W-1:0] sum_re;
  logic signed [ACC_W-1:0] sum_im;

  assign symbol_re = ACC_W'(symbol.re);
  assign symbol_im = ACC_W'(symbol.im);

  // z conj(P) as shift-add terms of both constants
  always_comb begin
    sum_re = ROUND_BIAS;
    sum_im = ROUND_BIAS;
    for (int k = 0; k < DIGITS; k++) begin
      if (COS_PLUS[k]) begin
        sum_re = sum_re + (symbol_re <<< k);
        sum_im = sum_im + (symbol_im <<< k);
      end
      if (COS_MINUS[k]) begin
        sum_re = sum_re - (symbol_re <<< k);
        sum_im = sum_im - (symbol_im <<< k);
      end
      if (SIN_PLUS[k]) begin
        sum_re = sum_re + (symbol_im <<< k);
        sum_im = sum_im - (symbol_re <<< k);
      end
      if (SIN_MINUS[k]) begin
        sum_re = sum_re - (symbol_im <<< k);
        sum_im = sum_im + (symbol_re <<< k);
      end
    end
  end

  always_ff @(posedge clk) begin
    rotated_re <= sum_re[PHASOR_FRAC+:ROT_W];
    rotated_im <= sum_im[PHASOR_FRAC+:ROT_W];
  end

endmodule
