module mh_csr_formal
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic                  request_data,
    input logic                  request_strobe,
    input logic                  pready,

    input logic marker
);

  localparam int FRAME_COUNT_W = $clog2(SUPERFRAME_CLOCKS);
  localparam logic [APB_ADDR_W-1:0] COMMIT_ADDR = APB_ADDR_W'('h004);

  logic [FRAME_COUNT_W-1:0] frame_count;
  logic reset_commit;
  logic pending;
  logic access;
  logic held;
  logic commit_clock;
  logic request_write;

  assign access = psel && penable;
  assign held = rst_n && pwrite && frame_count < FRAME_COUNT_W'(2);
  assign commit_clock = rst_n && frame_count == '0 && (pending || reset_commit);
  assign request_write = access && pready && pwrite && paddr == COMMIT_ADDR && request_strobe && request_data;

  // superframe count and requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_count <= '0;
    end else begin
      frame_count <= frame_count + FRAME_COUNT_W'(1);
    end
    reset_commit <= !rst_n;

    if (!presetn) begin
      pending <= 1'b0;
    end else if (request_write) begin
      pending <= 1'b1;
    end else if (commit_clock) begin
      pending <= 1'b0;
    end
  end

`ifdef FORMAL
  logic idle_ok;
  logic wait_ok;
  logic marker_ok;

  assign idle_ok   = presetn || !pready;
  assign wait_ok   = !presetn || !access || pready == !held;

  // The marker is free while rst_n is low because the datapath ignores it.
  // A register port reset in a boundary clock leaves open whether that
  // boundary commits, so the marker is not checked there either.
  assign marker_ok = !rst_n || (!presetn && frame_count == '0) || marker == commit_clock;
`endif

`ifdef FORMAL_CSR_IDLE
  assert property (@(posedge clk) idle_ok);
`elsif FORMAL_CSR_WAIT
  assert property (@(posedge clk) wait_ok);
`elsif FORMAL_CSR_MARKER
  assert property (@(posedge clk) marker_ok);
`elsif FORMAL
`else
  no_transfer_in_reset :
  assert property (@(posedge clk) !presetn |-> !pready)
  else $error("transfer completed while presetn is low");

  write_hold :
  assert property (@(posedge clk) presetn && access |-> pready == !held)
  else $error("wait states wrong: write %0b count %0d pready %0b", pwrite, frame_count, pready);

  commit_at_boundary :
  assert property (@(posedge clk) rst_n && (presetn || frame_count != '0) |-> marker == commit_clock)
  else $error("marker %0b at count %0d, request pending %0b", marker, frame_count, pending);
`endif

endmodule

bind mh_csr mh_csr_formal u_mh_csr_formal (
    .clk           (clk),
    .rst_n         (rst_n),
    .presetn       (presetn),
    .paddr         (paddr),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .request_data  (pwdata[0]),
    .request_strobe(pstrb[0]),
    .pready        (pready),
    .marker        (marker)
);
