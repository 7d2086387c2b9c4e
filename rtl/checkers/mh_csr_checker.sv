module mh_csr_checker
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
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
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    input logic marker,
    input sc_cfg_t [NUM_SC-1:0] cfg_sc,
    input fo_cfg_t cfg_fo,
    input cpr_cfg_t cfg_cpr,
    input adapt_cfg_t cfg_adapt,
    input coef_set_t [NUM_SC-1:0] cfg_coef,
    input logic [NUM_SC-1:0] cfg_load,

    input logic [NUM_SC-1:0] slip,
    input logic [NUM_SC-1:0] reseed,
    input logic [NUM_SC-1:0] slip_clear,
    input logic [NUM_SC-1:0] reseed_clear,
    input logic [NUM_SC-1:0][COUNT_W-1:0] slip_count,
    input logic [NUM_SC-1:0][COUNT_W-1:0] reseed_count
);

  localparam int FRAME_COUNT_W = $clog2(SUPERFRAME_CLOCKS);

  logic [FRAME_COUNT_W-1:0] frame_count;
  logic commit_clock;
  logic hold_window;
  logic access;
  logic rst_n_q;
  logic reset_commit_q;
  logic commit_q;

  // own superframe count
  always_ff @(posedge clk) begin
    if (!rst_n) frame_count <= '0;
    else frame_count <= frame_count + 1'b1;
  end

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    reset_commit_q <= rst_n && !rst_n_q;
    commit_q <= rst_n && marker;
  end

  assign commit_clock = rst_n && frame_count == '0;
  assign hold_window = rst_n && frame_count < FRAME_COUNT_W'(2);
  assign access = psel && penable;

  // slave responses
  a_no_ready_in_reset :
  assert property (@(posedge clk) !presetn |-> !pready);

  a_ready_in_access :
  assert property (@(posedge clk) pready |-> access);

  a_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  a_read_data_zero :
  assert property (@(posedge clk) !(pready && !pwrite && !pslverr) |-> prdata == '0);

  a_read_not_held :
  assert property (@(posedge clk) presetn && access && !pwrite |-> pready);

  a_write_held :
  assert property (@(posedge clk) access && pwrite && hold_window |-> !pready);

  a_write_not_held :
  assert property (@(posedge clk) presetn && access && pwrite && !hold_window |-> pready);

  a_unaligned_error :
  assert property (@(posedge clk) pready && paddr[1:0] != 2'b00 |-> pslverr);

  a_beyond_map_error :
  assert property (@(posedge clk) pready && paddr[11:10] == 2'b11 |-> pslverr);

  // requester behaviour
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!presetn) penable |-> psel);

  // the slave takes the address in the clock before the access phase
  a_access_after_select :
  assert property (@(posedge clk) disable iff (!presetn) access |-> $past(psel));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!presetn) psel && !penable |=> access);

  a_waiting_access_stable :
  assert property (@(posedge clk) access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // commit marker
  a_marker_in_commit_clock :
  assert property (@(posedge clk) rst_n && marker |-> commit_clock);

  a_marker_after_reset :
  assert property (@(posedge clk) rst_n && !rst_n_q |-> marker);

  a_reset_commit_loads_all :
  assert property (@(posedge clk) rst_n && reset_commit_q |-> cfg_load == '1);

  // active configuration
  a_cfg_stable :
  assert property (@(posedge clk) rst_n && rst_n_q && !commit_q |-> $stable(
      cfg_sc
  ) && $stable(
      cfg_fo
  ) && $stable(
      cfg_cpr
  ) && $stable(
      cfg_adapt
  ) && $stable(
      cfg_load
  ));

  // the equalizer loads the shadow taps in the clock after the commit
  a_coef_stable_after_commit :
  assert property (@(posedge clk) rst_n && commit_q && $past(presetn) |-> $stable(cfg_coef));

  // slip and re-seed counters
  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    a_slip_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        slip_clear[sc] |=> slip_count[sc] == COUNT_W'($past(
        slip[sc]
    )));

    a_slip_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        !slip_clear[sc] |=> slip_count[sc] == $past(
        slip_count[sc]
    ) + COUNT_W'($past(
        slip[sc]
    ) && $past(
        slip_count[sc]
    ) != '1));

    a_reseed_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        reseed_clear[sc] |=> reseed_count[sc] == COUNT_W'($past(
        reseed[sc]
    )));

    a_reseed_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        !reseed_clear[sc] |=> reseed_count[sc] == $past(
        reseed_count[sc]
    ) + COUNT_W'($past(
        reseed[sc]
    ) && $past(
        reseed_count[sc]
    ) != '1));
  end

  c_held_write :
  cover property (@(posedge clk) access && pwrite && hold_window && presetn);

  c_commit :
  cover property (@(posedge clk) rst_n && rst_n_q && marker);

endmodule

bind mh_csr mh_csr_checker #(
    .NUM_SC(NUM_SC)
) u_mh_csr_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .presetn     (presetn),
    .paddr       (paddr),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .marker      (marker),
    .cfg_sc      (cfg_if.sc),
    .cfg_fo      (cfg_if.fo),
    .cfg_cpr     (cfg_if.cpr),
    .cfg_adapt   (cfg_if.adapt),
    .cfg_coef    (cfg_if.coef),
    .cfg_load    (cfg_if.load),
    .slip        (status_if.slip),
    .reseed      (status_if.reseed),
    .slip_clear  (slip_clear),
    .reseed_clear(reseed_clear),
    .slip_count  (slip_count),
    .reseed_count(reseed_count)
);
