module mh_wavg_interval_formal
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic boundary
);

  localparam int GAP_W = $clog2(WINDOW_WORDS + 1);
  localparam logic [GAP_W-1:0] FULL = GAP_W'(WINDOW_WORDS);

  // clocks since the last boundary, saturating at one interval
  logic seen;
  logic [GAP_W-1:0] gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
      gap  <= '0;
    end else if (boundary) begin
      seen <= 1'b1;
      gap  <= GAP_W'(1);
    end else if (gap != FULL) begin
      gap <= gap + 1'b1;
    end
  end

`ifdef FORMAL_WAVG_INTERVAL
  assert property (@(posedge clk) !rst_n || !boundary || !seen || gap == FULL);
`elsif FORMAL
`else
  interval_not_shortened :
  assert property (@(posedge clk) disable iff (!rst_n) boundary && seen |-> gap == FULL)
  else $error("interval of %0d clocks", gap);
`endif

endmodule

bind mh_wavg mh_wavg_interval_formal u_mh_wavg_interval_formal (
    .clk     (clk),
    .rst_n   (rst_n),
    .boundary(boundary)
);
