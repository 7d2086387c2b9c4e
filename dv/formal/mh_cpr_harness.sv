module mh_cpr_harness
  import mh_pkg::*;
#(
    parameter int NUM_SC = 1
) (
    input logic clk,
    input logic reset_release,
    input logic presetn,

    input logic [NUM_SC-1:0] in_valid,
    input logic [NUM_SC-1:0][NUM_LANES-1:0] in_pilot,
    input logic [NUM_SC-1:0][NUM_POL-1:0][SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] in_i,
    input logic [NUM_SC-1:0][NUM_POL-1:0][SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] in_q,

    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot
);

  logic started = 1'b0;
  logic rst_n;

  // The first clock is a reset clock, and rst_n can fall again at any time later.
  assign rst_n = started && reset_release;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  logic [NUM_SC-1:0][NUM_LANES-1:0] out_valid;
  logic [NUM_SC-1:0][NUM_LANES-1:0] out_pilot;
  logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_i;
  logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_q;
  logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][HARD_W-1:0] out_hard;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  mh_cpr #(
      .NUM_SC(NUM_SC)
  ) u_cpr (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .in_valid (in_valid),
      .in_pilot (in_pilot),
      .in_i     (in_i),
      .in_q     (in_q),
      .out_valid(out_valid),
      .out_pilot(out_pilot),
      .out_i    (out_i),
      .out_q    (out_q),
      .out_hard (out_hard),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr)
  );

endmodule
