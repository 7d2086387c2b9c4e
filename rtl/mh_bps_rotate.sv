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

  // The table is sampled half a step off zero, so the mirrored phasor (C', -S') differs from the
  // conjugate (C, -S) by a step or two. The products with C and S are shared and the residues
  // C' - C and S' - S are added as small extra terms, which keeps every rotation exact.
  localparam phasor_t MIRRORED = test_phasor(NUM_TEST_PHASES - PHASE_INDEX);
  localparam int COS_STEP = int'(MIRRORED.re) - int'(PHASOR.re);
  localparam int SIN_STEP = -int'(MIRRORED.im) - int'(PHASOR.im);

  // The digit chain rotates +t alone, or adds the residues of -t, whose sine term has the opposite
  // sign, so that constant is negated.
  localparam int CHAIN_COS = MIRROR ? COS_STEP : int'(PHASOR.re);
  localparam int CHAIN_SIN = MIRROR ? -SIN_STEP : int'(PHASOR.im);
  localparam logic [DIGITS-1:0] CHAIN_COS_PLUS = csd_digits(CHAIN_COS, 1'b0);
  localparam logic [DIGITS-1:0] CHAIN_COS_MINUS = csd_digits(CHAIN_COS, 1'b1);
  localparam logic [DIGITS-1:0] CHAIN_SIN_PLUS = csd_digits(CHAIN_SIN, 1'b0);
  localparam logic [DIGITS-1:0] CHAIN_SIN_MINUS = csd_digits(CHAIN_SIN, 1'b1);

  logic signed [ACC_W-1:0] symbol_re;
  logic signed [ACC_W-1:0] symbol_im;
  logic signed [ACC_W-1:0] chain_start_re;
  logic signed [ACC_W-1:0] chain_start_im;

  assign symbol_re = ACC_W'(symbol.re);
  assign symbol_im = ACC_W'(symbol.im);

  // The digit terms are placed by generate blocks, so a digit that is zero costs no adder and no
  // run-time branch. Each stage adds the cosine and then the sine digit of its weight.
  for (genvar k = 0; k < DIGITS; k++) begin : g_chain
    logic signed [ACC_W-1:0] start_re;
    logic signed [ACC_W-1:0] start_im;
    logic signed [ACC_W-1:0] cos_re;
    logic signed [ACC_W-1:0] cos_im;
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [ACC_W-1:0] sum_re;
    logic signed [ACC_W-1:0] sum_im;
    /* verilator lint_on UNUSEDSIGNAL */

    if (k == 0) begin : g_first
      assign start_re = chain_start_re;
      assign start_im = chain_start_im;
    end else begin : g_next
      assign start_re = g_chain[k-1].sum_re;
      assign start_im = g_chain[k-1].sum_im;
    end

    if (CHAIN_COS_PLUS[k]) begin : g_cos_plus
      assign cos_re = start_re + (symbol_re <<< k);
      assign cos_im = start_im + (symbol_im <<< k);
    end else if (CHAIN_COS_MINUS[k]) begin : g_cos_minus
      assign cos_re = start_re - (symbol_re <<< k);
      assign cos_im = start_im - (symbol_im <<< k);
    end else begin : g_cos_none
      assign cos_re = start_re;
      assign cos_im = start_im;
    end

    if (CHAIN_SIN_PLUS[k]) begin : g_sin_plus
      assign sum_re = cos_re + (symbol_im <<< k);
      assign sum_im = cos_im - (symbol_re <<< k);
    end else if (CHAIN_SIN_MINUS[k]) begin : g_sin_minus
      assign sum_re = cos_re - (symbol_im <<< k);
      assign sum_im = cos_im + (symbol_re <<< k);
    end else begin : g_sin_none
      assign sum_re = cos_re;
      assign sum_im = cos_im;
    end
  end

  if (!MIRROR) begin : g_single
    assign chain_start_re = ROUND_BIAS;
    assign chain_start_im = ROUND_BIAS;

    always_ff @(posedge clk) begin
      rotated_re[0] <= g_chain[DIGITS-1].sum_re[PHASOR_FRAC+:ROT_W];
      rotated_im[0] <= g_chain[DIGITS-1].sum_im[PHASOR_FRAC+:ROT_W];
    end
  end else begin : g_mirror
    typedef struct packed {
      logic [ACC_W-1:0] sum;
      logic [ACC_W-1:0] carry;
    } redundant_t;

    // A negative digit enters as the inverted term, so each redundant product is short by the
    // number of its negative digits.
    localparam logic signed [ACC_W-1:0] COS_SHORT = ACC_W'($countones(COS_MINUS));
    localparam logic signed [ACC_W-1:0] SIN_SHORT = ACC_W'($countones(SIN_MINUS));

    // Carry-save sum of the digit terms of one constant, products 0 to 3 being re x C, im x C,
    // re x S and im x S. The first two terms are taken as they are and every further term costs
    // one row of full adders, with no carry propagation.
    for (genvar product = 0; product < 4; product++) begin : g_product
      localparam logic [DIGITS-1:0] PLUS = product < 2 ? COS_PLUS : SIN_PLUS;
      localparam logic [DIGITS-1:0] MINUS = product < 2 ? COS_MINUS : SIN_MINUS;

      logic [ACC_W-1:0] value;

      assign value = product % 2 == 0 ? symbol_re : symbol_im;

      for (genvar k = 0; k < DIGITS; k++) begin : g_digit
        localparam int RANK = $countones((PLUS | MINUS) & DIGITS'((1 << k) - 1));

        // a stage without a digit passes its input on, and the first stage ignores it
        /* verilator lint_off UNUSEDSIGNAL */
        redundant_t start;
        logic [ACC_W-1:0] term;
        /* verilator lint_on UNUSEDSIGNAL */
        redundant_t result;

        if (k == 0) begin : g_first
          assign start = '0;
        end else begin : g_next
          assign start = g_digit[k-1].result;
        end

        if (MINUS[k]) begin : g_negative
          assign term = ~(value << k);
        end else begin : g_positive
          assign term = value << k;
        end

        if (!PLUS[k] && !MINUS[k]) begin : g_none
          assign result = start;
        end else if (RANK == 0) begin : g_sum
          assign result = '{sum: term, carry: start.carry};
        end else if (RANK == 1) begin : g_carry
          assign result = '{sum: start.sum, carry: term};
        end else begin : g_row
          assign result.sum = start.sum ^ start.carry ^ term;
          assign result.carry = ((start.sum & start.carry) | (start.sum & term) |
              (start.carry & term)) << 1;
        end
      end
    end

    redundant_t re_cos;
    redundant_t im_cos;
    redundant_t re_sin;
    redundant_t im_sin;

    assign re_cos = g_product[0].g_digit[DIGITS-1].result;
    assign im_cos = g_product[1].g_digit[DIGITS-1].result;
    assign re_sin = g_product[2].g_digit[DIGITS-1].result;
    assign im_sin = g_product[3].g_digit[DIGITS-1].result;

    // only the rounded bits are kept, the rest just carry into them
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [ACC_W-1:0] plus_re;
    logic signed [ACC_W-1:0] plus_im;
    /* verilator lint_on UNUSEDSIGNAL */

    // phase +t
    always_comb begin
      plus_re = ROUND_BIAS + re_cos.sum + re_cos.carry + COS_SHORT + im_sin.sum + im_sin.carry +
          SIN_SHORT;
      plus_im = ROUND_BIAS + im_cos.sum + im_cos.carry + COS_SHORT - re_sin.sum - re_sin.carry -
          SIN_SHORT;
    end

    // phase -t, completed by the residue terms of the digit chain
    assign chain_start_re = ROUND_BIAS + re_cos.sum + re_cos.carry + COS_SHORT - im_sin.sum -
        im_sin.carry - SIN_SHORT;
    assign chain_start_im = ROUND_BIAS + im_cos.sum + im_cos.carry + COS_SHORT + re_sin.sum +
        re_sin.carry + SIN_SHORT;

    always_ff @(posedge clk) begin
      rotated_re[0] <= plus_re[PHASOR_FRAC+:ROT_W];
      rotated_im[0] <= plus_im[PHASOR_FRAC+:ROT_W];
      rotated_re[1] <= g_chain[DIGITS-1].sum_re[PHASOR_FRAC+:ROT_W];
      rotated_im[1] <= g_chain[DIGITS-1].sum_im[PHASOR_FRAC+:ROT_W];
    end
  end

endmodule
