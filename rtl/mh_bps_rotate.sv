module mh_bps_rotate
  import mh_pkg::*;
#(
    parameter  int PHASE_INDEX = 0,
    parameter  bit MIRROR      = 1'b0,
    localparam int NUM_OUT     = MIRROR ? 2 : 1
) (
    input logic clk,

    input sym_t symbol,

    // entry 1 is the mirrored phase, index NUM_TEST_PHASES - PHASE_INDEX
    output logic signed [ROT_W-1:0] rotated_re[NUM_OUT],
    output logic signed [ROT_W-1:0] rotated_im[NUM_OUT]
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

  assign symbol_re = ACC_W'(symbol.re);
  assign symbol_im = ACC_W'(symbol.im);

  if (!MIRROR) begin : g_single
    logic signed [ACC_W-1:0] sum_re;
    logic signed [ACC_W-1:0] sum_im;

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
      rotated_re[0] <= sum_re[PHASOR_FRAC+:ROT_W];
      rotated_im[0] <= sum_im[PHASOR_FRAC+:ROT_W];
    end

  end else begin : g_mirror
    typedef struct packed {
      logic [ACC_W-1:0] sum;
      logic [ACC_W-1:0] carry;
    } redundant_t;

    // The table is sampled half a step off zero, so the mirrored phasor (C', -S') differs from the
    // conjugate (C, -S) by a step or two. The products with C and S are shared and the residues
    // C' - C and S' - S are added as small extra terms, which keeps every rotation exact.
    localparam phasor_t MIRRORED = test_phasor(NUM_TEST_PHASES - PHASE_INDEX);
    localparam int COS_STEP = int'(MIRRORED.re) - int'(PHASOR.re);
    localparam int SIN_STEP = -int'(MIRRORED.im) - int'(PHASOR.im);
    localparam logic [DIGITS-1:0] COS_STEP_PLUS = csd_digits(COS_STEP, 1'b0);
    localparam logic [DIGITS-1:0] COS_STEP_MINUS = csd_digits(COS_STEP, 1'b1);
    localparam logic [DIGITS-1:0] SIN_STEP_PLUS = csd_digits(SIN_STEP, 1'b0);
    localparam logic [DIGITS-1:0] SIN_STEP_MINUS = csd_digits(SIN_STEP, 1'b1);

    // A negative digit enters as the inverted term, so each redundant product is short by the
    // number of its negative digits.
    localparam logic signed [ACC_W-1:0] COS_SHORT = ACC_W'($countones(COS_MINUS));
    localparam logic signed [ACC_W-1:0] SIN_SHORT = ACC_W'($countones(SIN_MINUS));

    // Carry-save sum of the digit terms of one constant. The first two terms are taken as they are
    // and every further term costs one row of full adders, with no carry propagation.
    function automatic redundant_t redundant_product(input logic [ACC_W-1:0] value,
                                                     input logic [DIGITS-1:0] plus,
                                                     input logic [DIGITS-1:0] minus);
      redundant_t result;
      logic [ACC_W-1:0] term;
      logic [ACC_W-1:0] majority;
      int count;
      result = '0;
      count  = 0;
      for (int k = 0; k < DIGITS; k++) begin
        if (plus[k] || minus[k]) begin
          term = minus[k] ? ~(value << k) : value << k;
          if (count == 0) begin
            result.sum = term;
          end else if (count == 1) begin
            result.carry = term;
          end else begin
            majority = (result.sum & result.carry) | (result.sum & term) | (result.carry & term);
            result.sum = result.sum ^ result.carry ^ term;
            result.carry = majority << 1;
          end
          count++;
        end
      end
      return result;
    endfunction

    redundant_t re_cos;
    redundant_t im_cos;
    redundant_t re_sin;
    redundant_t im_sin;

    // only the rounded bits are kept, the rest just carry into them
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [ACC_W-1:0] plus_re;
    logic signed [ACC_W-1:0] plus_im;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [ACC_W-1:0] minus_re;
    logic signed [ACC_W-1:0] minus_im;

    // shared products
    always_comb begin
      re_cos = redundant_product(symbol_re, COS_PLUS, COS_MINUS);
      im_cos = redundant_product(symbol_im, COS_PLUS, COS_MINUS);
      re_sin = redundant_product(symbol_re, SIN_PLUS, SIN_MINUS);
      im_sin = redundant_product(symbol_im, SIN_PLUS, SIN_MINUS);
    end

    // phase +t
    always_comb begin
      plus_re = ROUND_BIAS + re_cos.sum + re_cos.carry + COS_SHORT + im_sin.sum + im_sin.carry +
          SIN_SHORT;
      plus_im = ROUND_BIAS + im_cos.sum + im_cos.carry + COS_SHORT - re_sin.sum - re_sin.carry -
          SIN_SHORT;
    end

    // phase -t with the residue terms
    always_comb begin
      minus_re = ROUND_BIAS + re_cos.sum + re_cos.carry + COS_SHORT - im_sin.sum - im_sin.carry -
          SIN_SHORT;
      minus_im = ROUND_BIAS + im_cos.sum + im_cos.carry + COS_SHORT + re_sin.sum + re_sin.carry +
          SIN_SHORT;
      for (int k = 0; k < DIGITS; k++) begin
        if (COS_STEP_PLUS[k]) begin
          minus_re = minus_re + (symbol_re <<< k);
          minus_im = minus_im + (symbol_im <<< k);
        end
        if (COS_STEP_MINUS[k]) begin
          minus_re = minus_re - (symbol_re <<< k);
          minus_im = minus_im - (symbol_im <<< k);
        end
        if (SIN_STEP_PLUS[k]) begin
          minus_re = minus_re - (symbol_im <<< k);
          minus_im = minus_im + (symbol_re <<< k);
        end
        if (SIN_STEP_MINUS[k]) begin
          minus_re = minus_re + (symbol_im <<< k);
          minus_im = minus_im - (symbol_re <<< k);
        end
      end
    end

    always_ff @(posedge clk) begin
      rotated_re[0] <= plus_re[PHASOR_FRAC+:ROT_W];
      rotated_im[0] <= plus_im[PHASOR_FRAC+:ROT_W];
      rotated_re[1] <= minus_re[PHASOR_FRAC+:ROT_W];
      rotated_im[1] <= minus_im[PHASOR_FRAC+:ROT_W];
    end
  end

endmodule
