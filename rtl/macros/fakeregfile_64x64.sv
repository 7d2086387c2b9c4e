module fakeregfile_64x64 (
    input logic rclk,
    input logic wclk,

    input  logic [ 5:0] raddr_in,
    input  logic        ren_in,
    output logic [63:0] rdata_out,

    input logic [ 5:0] waddr_in,
    input logic        wen_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);

  mh_regfile_model #(
      .WORDS(64),
      .WIDTH(64)
  ) u_model (
      .rclk,
      .wclk,
      .raddr_in,
      .ren_in,
      .rdata_out,
      .waddr_in,
      .wen_in,
      .wdata_in,
      .wmask_in
  );

endmodule
