module mh_ram_checker #(
    parameter int ADDR_W = 1
) (
    input logic clk,

    input logic              write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic              read_enable,
    input logic [ADDR_W-1:0] read_address
);

  // The wrapper has no reset, so the check starts one clock late. The first
  // edge samples address counters that no reset has reached yet.
  a_no_read_of_written_word :
  assert property (@(posedge clk) ##1
      !(write_enable && read_enable && write_address == read_address));

endmodule

bind mh_ram_1r1w mh_ram_checker #(
    .ADDR_W(ADDR_W)
) u_ram_checker (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address)
);
