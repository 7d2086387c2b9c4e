module mh_wavg_weights_formal
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX,
    localparam int JOB_CLOCKS = 33
) (
    input logic clk,
    input logic rst_n,

    input logic [JOB_CLOCKS:1] since_boundary,
    input logic [  NUM_SC-1:0] active,

    input logic [NUM_SC-1:0][WEIGHT_USE_W-1:0] weight,
    input logic weights_zero
);

  localparam int SUM_W = WEIGHT_USE_W + $clog2(NUM_SC + 1);
  localparam logic [SUM_W-1:0] ONE = SUM_W'(1) << (WEIGHT_USE_W - 1);
  localparam logic [4:0] SETTLE_CLOCKS = 5'd15;

  logic [SUM_W-1:0] sum;
  logic sum_ok;
`ifdef FORMAL
  logic zero_ok;
`endif

  logic [NUM_SC-1:0] job_inactive;
  logic [1:0][NUM_SC-1:0] pending_inactive;
  logic write_slot;
  logic read_slot;
  logic [NUM_SC-1:0] applied_inactive;
  logic applied;
  logic [4:0] settle;
  logic [NUM_SC-1:0] held_weight;

  // sum of the weights in use
  always_comb begin
    sum = '0;
    for (int k = 0; k < NUM_SC; k++) begin
      sum = sum + SUM_W'(weight[k]);
    end
    sum_ok = weights_zero ? (sum == '0) : (sum == ONE);
  end

  // A subcarrier counts as inactive for a boundary only when active is low
  // in every clock of the first 16 after it. This covers the slot in which
  // the unit reads it without depending on the exact slot.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot <= 1'b0;
      read_slot <= 1'b0;
      applied <= 1'b0;
      settle <= '0;
    end else begin
      if (since_boundary[16]) begin
        write_slot <= !write_slot;
      end
      if (since_boundary[JOB_CLOCKS]) begin
        read_slot <= !read_slot;
        applied <= 1'b1;
        settle <= '0;
      end else if (settle != '1) begin
        settle <= settle + 5'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (since_boundary[1]) begin
      job_inactive <= ~active;
    end else begin
      job_inactive <= job_inactive & ~active;
    end
    if (since_boundary[16]) begin
      pending_inactive[write_slot] <= job_inactive & ~active;
    end
    if (since_boundary[JOB_CLOCKS]) begin
      applied_inactive <= pending_inactive[read_slot];
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_SC; k++) begin
      held_weight[k] = applied_inactive[k] && weight[k] != '0;
    end
  end

`ifdef FORMAL
  assign zero_ok = !applied || settle < SETTLE_CLOCKS || held_weight == '0;
`endif

`ifdef FORMAL_WEIGHT_SUM
  assert property (@(posedge clk) !rst_n || sum_ok);
`elsif FORMAL_WEIGHT_ZERO
  assert property (@(posedge clk) !rst_n || zero_ok);
`elsif FORMAL
`else
  weight_sum :
  assert property (@(posedge clk) disable iff (!rst_n) sum_ok)
  else $error("weights in use do not sum to one: sum %0h zero %0b", sum, weights_zero);

  inactive_weight_zero :
  assert property (@(posedge clk) disable iff (!rst_n) applied && settle >= SETTLE_CLOCKS |-> held_weight == '0)
  else $error("inactive subcarrier holds weight: mask %0b", held_weight);
`endif

endmodule

bind mh_wavg_weights mh_wavg_weights_formal #(
    .NUM_SC(NUM_SC)
) u_mh_wavg_weights_formal (
    .clk           (clk),
    .rst_n         (rst_n),
    .since_boundary(since_boundary),
    .active        (active),
    .weight        (weight),
    .weights_zero  (weights_zero)
);
