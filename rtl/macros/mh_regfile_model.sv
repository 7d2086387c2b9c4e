module mh_regfile_model #(
    parameter int WORDS = 32,
    parameter int WIDTH = 46,
    localparam int ADDRESS_W = $clog2(WORDS)
) (
    input logic rclk,
    input logic wclk,

    input  logic [ADDRESS_W-1:0] raddr_in,
    input  logic                 ren_in,
    output logic [    WIDTH-1:0] rdata_out,

    input logic [ADDRESS_W-1:0] waddr_in,
    input logic                 wen_in,
    input logic [    WIDTH-1:0] wdata_in,
    input logic [    WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[WORDS];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The output is x after a clock without a read and after a read of the word
  // written at the same edge, so a user that relies on either sees x.
  always_ff @(posedge rclk) begin
    if (!ren_in || (wen_in && waddr_in == raddr_in)) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
