module mh_phasor
  import mh_pkg::*;
(
    input  logic    clk,
    input  phase_t  phase,
    output phasor_t phasor
);

  import mh_phasor_table_pkg::PHASOR_COS;

  logic [1:0] quadrant;
  logic [PHASOR_ROM_W-1:0] offset;
  logic signed [PHASOR_W-1:0] cos_value;
  logic signed [PHASOR_W-1:0] sin_value;

  assign quadrant = phase[PHASE_W-1-:2];
  assign offset = phase[PHASOR_ROM_W-1:0];

  // the table is sampled half a step off zero, so sine is the mirrored cosine
  assign cos_value = PHASOR_W'(PHASOR_COS[offset]);
  assign sin_value = PHASOR_W'(PHASOR_COS[~offset]);

  always_ff @(posedge clk) begin
    unique case (quadrant)
      2'd0: phasor <= '{re: cos_value, im: sin_value};
      2'd1: phasor <= '{re: -sin_value, im: cos_value};
      2'd2: phasor <= '{re: -cos_value, im: -sin_value};
      default: phasor <= '{re: sin_value, im: -cos_value};
    endcase
  end

endmodule
