module mh_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input logic              write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic [ WIDTH-1:0] write_data,

    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data
);

  // contents are never reset, so every read must be qualified by a reset valid bit
  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      memory[write_address] <= write_data;
    end
  end

  // a read of the address written in the same clock is undefined, a macro may return either word
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= memory[read_address];
    end
  end

endmodule
