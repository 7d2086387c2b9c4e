module mh_wavg_anchor_formal
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic        [   NUM_SC-1:0][NUM_LANES-1:0] can_anchor,
    input logic        [   NUM_SC-1:0][NUM_LANES-1:0] carries_signal,
    input logic        [   NUM_SC-1:0][NUM_LANES-1:0] could_contribute,
    input lane_phase_t [   NUM_SC-1:0]                phase,
    input phase_t                                     psi,
    input logic        [    REF_W-1:0]                reference,
    input logic        [   NUM_SC-1:0]                weighted,
    input logic        [   NUM_SC-1:0]                fresh,
    input lane_phase_t                                anchor,
    input logic        [NUM_LANES-1:0]                anchor_is_subcarrier
);

  // the rules of the anchor choice, taken one after another
  lane_phase_t expected;
  logic [NUM_LANES-1:0] expected_subcarrier;
  logic [NUM_LANES-1:0] lane_match;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic chosen;
      logic open;

      chosen = 1'b0;
      open = 1'b0;
      expected[lane] = psi;

      for (int sc = 0; sc < NUM_SC; sc++) begin
        open |= could_contribute[sc][lane];
      end

      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (!chosen && REF_W'(sc) == reference && can_anchor[sc][lane] && weighted[sc]) begin
          chosen = 1'b1;
          expected[lane] = phase[sc][lane];
        end
      end
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (!chosen && REF_W'(sc) != reference && can_anchor[sc][lane] && !fresh[sc] && weighted[sc]) begin
          chosen = 1'b1;
          expected[lane] = phase[sc][lane];
        end
      end
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (!chosen && REF_W'(sc) == reference && (can_anchor[sc][lane] || !open && carries_signal[sc][lane])) begin
          chosen = 1'b1;
          expected[lane] = phase[sc][lane];
        end
      end
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (!chosen && REF_W'(sc) != reference && can_anchor[sc][lane]) begin
          chosen = 1'b1;
          expected[lane] = phase[sc][lane];
        end
      end
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (!chosen && !open && carries_signal[sc][lane]) begin
          chosen = 1'b1;
          expected[lane] = phase[sc][lane];
        end
      end

      expected_subcarrier[lane] = chosen;
      lane_match[lane] = anchor[lane] == expected[lane] && anchor_is_subcarrier[lane] == chosen;
    end
  end

`ifdef FORMAL_WAVG_ANCHOR
  assert property (@(posedge clk) !rst_n || lane_match == '1);
`elsif FORMAL
`else
  anchor_by_rules :
  assert property (@(posedge clk) disable iff (!rst_n) lane_match == '1)
  else $error("anchor %p, rules give %p (subcarrier %b, %b)", anchor, expected, anchor_is_subcarrier,
              expected_subcarrier);
`endif

endmodule

bind mh_wavg mh_wavg_anchor_formal #(
    .NUM_SC(NUM_SC)
) u_mh_wavg_anchor_formal (
    .clk                 (clk),
    .rst_n               (rst_n),
    .can_anchor          (can_anchor),
    .carries_signal      (carries_signal),
    .could_contribute    (could_contribute),
    .phase               (in_if.phase),
    .psi                 (psi),
    .reference           (reference),
    .weighted            (weighted[NUM_SC-1:0]),
    .fresh               (fresh),
    .anchor              (anchor),
    .anchor_is_subcarrier(anchor_is_subcarrier)
);
