module mh_bps_argmin
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_TEST_PHASES-1:0][QUAL_W-1:0] window_sum,

    output logic [INDEX_W-1:0] index,
    output logic [ QUAL_W-1:0] quality
);

  localparam int GROUP = 4;
  localparam int NUM_GROUPS = NUM_TEST_PHASES / GROUP;
  localparam int PICK_W = $clog2(GROUP);

  // Every pair is compared at once, so a group costs one comparator level. Candidate i keeps its
  // place against a lower candidate only when strictly smaller, which gives ties to the lower one.
  function automatic logic [PICK_W-1:0] pick_min(input logic [GROUP-1:0][QUAL_W-1:0] value);
    logic [ GROUP-1:0] wins;
    logic [PICK_W-1:0] choice;
    for (int i = 0; i < GROUP; i++) begin
      wins[i] = 1'b1;
      for (int j = 0; j < GROUP; j++) begin
        if (j < i && value[j] <= value[i]) wins[i] = 1'b0;
        if (j > i && value[j] < value[i]) wins[i] = 1'b0;
      end
    end
    choice = '0;
    for (int i = 0; i < GROUP; i++) begin
      if (wins[i]) choice = choice | PICK_W'(i);
    end
    return choice;
  endfunction

  logic [NUM_GROUPS-1:0][PICK_W-1:0] pick;
  logic [NUM_GROUPS-1:0][PICK_W-1:0] group_pick;
  logic [NUM_GROUPS-1:0][QUAL_W-1:0] group_min;
  logic [PICK_W-1:0] final_pick;

  // first level, within groups of four phases
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      pick[group] = pick_min(window_sum[GROUP*group+:GROUP]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_pick <= '0;
      group_min  <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        group_pick[group] <= pick[group];
        group_min[group]  <= window_sum[GROUP*group+int'(pick[group])];
      end
    end
  end

  // second level, across groups
  assign final_pick = pick_min(group_min);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index   <= '0;
      quality <= '0;
    end else begin
      index   <= {final_pick, group_pick[final_pick]};
      quality <= group_min[final_pick];
    end
  end

endmodule
