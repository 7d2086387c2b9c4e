module mh_tb_adapt_probe
  import mh_pkg::*;
#(
    parameter int NUM_SC = 8
) ();

  logic [NUM_SC-1:0] update;
  logic [NUM_SC-1:0][1:0] mode;
  logic signed [NUM_SC-1:0][NUM_ROWS-1:0][NUM_TAPS-1:0][19:0] state_re;
  logic signed [NUM_SC-1:0][NUM_ROWS-1:0][NUM_TAPS-1:0][19:0] state_im;
  int clock_count;
  int shown;

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    assign update[sc] = tb_top.dut.u_eq_adapt.g_sc[sc].u_sc.u_coef.update_q;
    assign mode[sc] = tb_top.dut.u_eq_adapt.g_sc[sc].u_sc.mode;
    for (genvar row = 0; row < NUM_ROWS; row++) begin : g_row
      for (genvar tap = 0; tap < NUM_TAPS; tap++) begin : g_tap
        assign state_re[sc][row][tap] = tb_top.dut.u_eq_adapt.g_sc[sc].u_sc.u_coef.state[row][tap].re;
        assign state_im[sc][row][tap] = tb_top.dut.u_eq_adapt.g_sc[sc].u_sc.u_coef.state[row][tap].im;
      end
    end
  end

  always_comb begin
    mh_tb_adapt_pkg::probe_update = '0;
    mh_tb_adapt_pkg::probe_update[NUM_SC-1:0] = update;
    mh_tb_adapt_pkg::probe_mode = '0;
    mh_tb_adapt_pkg::probe_mode[NUM_SC-1:0] = mode;
  end

  // clocks since the end of datapath reset, so the state seen here is the one after clock count - 1
  always @(posedge tb_top.bus.clk) clock_count <= tb_top.bus.rst_n ? clock_count + 1 : 0;

  // coefficient state against the model in every clock
  always @(negedge tb_top.bus.clk) begin
    int seen_re;
    int seen_im;
    int model_re;
    int model_im;
    if (tb_top.bus.rst_n && clock_count >= 2 && mh_tb_adapt_pkg::state_checks) begin
      for (int sc = 0; sc < NUM_SC; sc++) begin
        for (int c = 0; c < NUM_ROWS * NUM_TAPS; c++) begin
          seen_re = int'($signed(state_re[sc][c/NUM_TAPS][c%NUM_TAPS]));
          seen_im = int'($signed(state_im[sc][c/NUM_TAPS][c%NUM_TAPS]));
          model_re = mh_tb_adapt_pkg::mh_adapt_probe("adapt_state_re", clock_count - 2, sc, c / NUM_TAPS, c % NUM_TAPS);
          model_im = mh_tb_adapt_pkg::mh_adapt_probe("adapt_state_im", clock_count - 2, sc, c / NUM_TAPS, c % NUM_TAPS);
          if (seen_re == model_re && seen_im == model_im) continue;
          mh_tb_adapt_pkg::state_errors++;
          if (shown < 10) begin
            shown++;
            $display("ERROR coefficient state after clock %0d sc %0d row %0d tap %0d: model %0d %0d, seen %0d %0d",
                     clock_count - 1, sc, c / NUM_TAPS, c % NUM_TAPS, model_re, model_im, seen_re, seen_im);
          end
        end
      end
    end
  end

endmodule

bind tb_top mh_tb_adapt_probe #(.NUM_SC(NUM_SC)) u_adapt_probe ();
