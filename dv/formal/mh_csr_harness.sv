module mh_csr_harness
  import mh_pkg::*;
#(
    parameter int NUM_SC = 1
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot
);

  logic started = 1'b0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic marker;

  logic last_psel;
  logic last_penable;
  logic last_pready;
  logic [APB_ADDR_W-1:0] last_paddr;
  logic last_pwrite;
  logic [APB_DATA_W-1:0] last_pwdata;
  logic [3:0] last_pstrb;
  logic continued;

  mh_cfg_if #(.NUM_SC(NUM_SC)) cfg ();
  mh_status_if #(.NUM_SC(NUM_SC)) status ();

  always_ff @(posedge clk) begin
    started <= 1'b1;
    last_psel <= psel;
    last_penable <= penable;
    last_pready <= pready;
    last_paddr <= paddr;
    last_pwrite <= pwrite;
    last_pwdata <= pwdata;
    last_pstrb <= pstrb;
  end

  // APB master. It is not reset by presetn, so a transfer can wait through a
  // register port reset.
  assign continued = started && last_psel && (!last_penable || !last_pready);

  always_comb begin
    assume (started || (!rst_n && !presetn));
    assume (!penable || psel);
    assume (!penable || continued);
    assume (!continued || (psel && penable));
    assume (!continued || (paddr == last_paddr && pwrite == last_pwrite));
    assume (!continued || (pwdata == last_pwdata && pstrb == last_pstrb));
  end

  mh_csr #(
      .NUM_SC(NUM_SC)
  ) u_csr (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .cfg_if   (cfg),
      .status_if(status),
      .marker   (marker)
  );

endmodule
