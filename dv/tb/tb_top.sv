module tb_top
  import mh_pkg::*;
  import mh_tb_pkg::*;
  import mh_tb_tests_pkg::*;
  import mh_tb_adapt_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  mh_tb_if bus ();

  logic [NUM_SC-1:0][NUM_LANES-1:0] out_valid;
  logic [NUM_SC-1:0][NUM_LANES-1:0] out_pilot;
  logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_i;
  logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_q;
  logic [NUM_SC-1:0][NUM_POL-1:0][NUM_LANES-1:0][HARD_W-1:0] out_hard;

  mh_env env;
  mh_test test;
  string test_name;

  initial begin
    bus.clk = 0;
    forever #1 bus.clk = ~bus.clk;
  end

  // The netlist has its size built in and keeps no internal names, so the gate-level build
  // sees the ports only.
`ifdef MH_GATE_LEVEL
  mh_cpr dut (
`else
  mh_cpr #(
      .NUM_SC(NUM_SC)
  ) dut (
`endif
      .clk      (bus.clk),
      .rst_n    (bus.rst_n),
      .presetn  (bus.presetn),
      .in_valid (bus.in_valid[NUM_SC-1:0]),
      .in_pilot (bus.in_pilot[NUM_SC-1:0]),
      .in_i     (bus.in_i[NUM_SC-1:0]),
      .in_q     (bus.in_q[NUM_SC-1:0]),
      .out_valid(out_valid),
      .out_pilot(out_pilot),
      .out_i    (out_i),
      .out_q    (out_q),
      .out_hard (out_hard),
      .paddr    (bus.paddr),
      .psel     (bus.psel),
      .penable  (bus.penable),
      .pwrite   (bus.pwrite),
      .pwdata   (bus.pwdata),
      .pstrb    (bus.pstrb),
      .pprot    (bus.pprot),
      .prdata   (bus.prdata),
      .pready   (bus.pready),
      .pslverr  (bus.pslverr)
  );

  always_comb begin
    bus.out_valid = '0;
    bus.out_pilot = '0;
    bus.out_i = '0;
    bus.out_q = '0;
    bus.out_hard = '0;
    bus.out_valid[NUM_SC-1:0] = out_valid;
    bus.out_pilot[NUM_SC-1:0] = out_pilot;
    bus.out_i[NUM_SC-1:0] = out_i;
    bus.out_q[NUM_SC-1:0] = out_q;
    bus.out_hard[NUM_SC-1:0] = out_hard;
  end

`ifndef MH_GATE_LEVEL
  assign bus.nco_phase = dut.nco_bus.phase;

  // averaging probes
  assign bus.common_phase = dut.u_wavg.common_phase;
  assign bus.weights_zero = dut.u_wavg.weights_zero;
  assign bus.reference_sc = dut.u_wavg.reference;
  for (genvar sc = 0; sc < NUM_SC_MAX; sc++) begin : g_wavg_probe
    if (sc < NUM_SC) begin : g_used
      assign bus.weight[sc] = dut.u_wavg.weight_in_use[sc];
      assign bus.failed[sc] = dut.u_wavg.failed[sc];
      assign bus.offset[sc] = dut.u_wavg.offset[sc];
    end else begin : g_unused
      assign bus.weight[sc] = '0;
      assign bus.failed[sc] = 1'b0;
      assign bus.offset[sc] = '0;
    end
  end

  // pilot probes
  for (genvar sc = 0; sc < NUM_SC_MAX; sc++) begin : g_pilot_probe
    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
      if (sc < NUM_SC) begin : g_used
        assign bus.correction[sc][pol] = dut.u_slice.g_sc[sc].u_sc.g_pol[pol].u_pilot.correction;
        assign bus.pilot_sync[sc][pol] = dut.u_slice.g_sc[sc].u_sc.g_pol[pol].u_pilot.in_sync;
      end else begin : g_unused
        assign bus.correction[sc][pol] = '0;
        assign bus.pilot_sync[sc][pol] = 1'b0;
      end
    end
  end

  // cover points of the test plan
  logic [NUM_SC-1:0][1:0] cover_health;
  logic [NUM_SC-1:0][NUM_POL-1:0] cover_slip;
  logic [NUM_SC-1:0][NUM_POL-1:0][1:0] cover_residual;
  logic [NUM_SC-1:0][MODE_W-1:0] cover_mode;
  logic [NUM_SC-1:0] cover_switch;
  logic [NUM_SC-1:0] cover_fall_back;
  logic [NUM_SC-1:0] cover_reseed;
  logic [NUM_SC-1:0][SKEW_W-1:0] cover_skew;
  logic [NUM_SC-1:0][PHASE_W-1:0] cover_offset;

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_cover_probe
    assign cover_health[sc] = dut.u_wavg.g_sc[sc].u_sc.state;
    assign cover_offset[sc] = dut.u_wavg.offset[sc];
    assign cover_skew[sc] = dut.cfg_bus.sc[sc].skew;
    assign cover_mode[sc] = dut.cfg_bus.sc[sc].adapt_mode;
    assign cover_switch[sc] = dut.u_eq_adapt.g_sc[sc].u_sc.u_control.switch_to_dd;
    assign cover_fall_back[sc] = dut.u_eq_adapt.g_sc[sc].u_sc.u_control.fall_back;
    assign cover_reseed[sc] = dut.u_eq_adapt.g_sc[sc].u_sc.u_control.reseed;
    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
      assign cover_slip[sc][pol] = dut.u_slice.g_sc[sc].u_sc.g_pol[pol].u_pilot.slip;
      assign cover_residual[sc][pol] = 2'(dut.u_slice.g_sc[sc].u_sc.g_pol[pol].u_pilot.tracked
          - dut.u_slice.g_sc[sc].u_sc.g_pol[pol].u_pilot.correction);
    end
  end

  mh_tb_cover #(
      .NUM_SC(NUM_SC)
  ) u_cover (
      .clk         (bus.clk),
      .rst_n       (bus.rst_n),
      .health_state(cover_health),
      .failed      (dut.u_wavg.failed),
      .offset      (cover_offset),
      .reference   (dut.u_wavg.reference),
      .preferred   (dut.cfg_bus.cpr.pref_ref),
      .common_phase(dut.u_wavg.common_phase[0]),
      .weights_zero(dut.u_wavg.weights_zero),
      .skew        (cover_skew),
      .restart     (dut.align_phase_bus.restart),
      .slip        (cover_slip),
      .residual    (cover_residual),
      .adapt_mode  (cover_mode),
      .switch_to_dd(cover_switch),
      .fall_back   (cover_fall_back),
      .reseed      (cover_reseed)
  );

  mh_tb_cover_apb u_cover_apb (
      .clk           (bus.clk),
      .rst_n         (bus.rst_n),
      .presetn       (bus.presetn),
      .access_done   (bus.pready),
      .access_write  (bus.pwrite),
      .access_error  (bus.pslverr),
      .access_mapped (dut.u_csr.access_mapped),
      .commit_write  (dut.u_csr.commit_write),
      .frame_position(dut.u_csr.frame_count)
  );
`endif

  initial begin
    env = new(bus, NUM_SC);
`ifdef MH_GATE_LEVEL
    env.ports_only = 1;
`endif
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "t_smoke";
    test = create_test(test_name, env);
    if (test == null) test = create_adapt_test(test_name, env);
    if (test == null) begin
      $display("%s FAILED: unknown test", test_name);
      $finish;
    end else begin
      test.run();
    end
  end

  // port rules
  property prdata_idle;
    @(posedge bus.clk) disable iff (!bus.checks_on)
      !(bus.psel && bus.penable && bus.pready && !bus.pwrite) |-> bus.prdata == '0;
  endproperty

  property ready_in_presetn;
    @(posedge bus.clk) disable iff (!bus.checks_on) !bus.presetn |-> !bus.pready;
  endproperty

  property quiet_in_reset;
    @(posedge bus.clk) disable iff (!bus.checks_on)
      !bus.rst_n && !$past(bus.rst_n) |-> out_valid == '0;
  endproperty

  property strb_on_reads;
    @(posedge bus.clk) disable iff (!bus.checks_on) bus.psel && !bus.pwrite |-> bus.pstrb == '0;
  endproperty

  assert property (prdata_idle)
  else env.assertion_failed("prdata_idle");
  assert property (ready_in_presetn)
  else env.assertion_failed("ready_in_presetn");
  assert property (quiet_in_reset)
  else env.assertion_failed("quiet_in_reset");
  assert property (strb_on_reads)
  else env.assertion_failed("strb_on_reads");

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_stimulus
    assert property (@(posedge bus.clk) disable iff (!bus.checks_on) $onehot0(bus.in_pilot[sc]))
    else env.assertion_failed($sformatf("pilot strobe of sc %0d", sc));
  end

endmodule
