module mh_cpr_latency_formal
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_SC-1:0] in_valid,
    input logic [NUM_SC-1:0][NUM_LANES-1:0] in_pilot,
    input logic [NUM_SC-1:0][NUM_LANES-1:0] out_valid,
    input logic [NUM_SC-1:0][NUM_LANES-1:0] out_pilot,

    input logic                 marker,
    input sc_cfg_t [NUM_SC-1:0] sc_cfg
);

  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int BACK_W = $clog2(MAX_SKEW_WORDS + 1);
  localparam int POSITION_W = SKEW_W + 2;
  localparam int START_W = $clog2(LAT_TOTAL + 1);

  // The history holds the lane flags of the last SLOTS words, written WRITE_LAG clocks after the
  // ports. Word w is mapped to output lanes MAP_LAG clocks after the ports, its sources are read
  // READ_LAG clocks after that, and the enable is applied at the check stage of mh_slice,
  // ENABLE_LAG clocks after the ports. These are the clocks of the data path, so that the proof
  // can pair each register here with one there.
  localparam int SLOT_W = 6;
  localparam int SLOTS = 2 ** SLOT_W;
  localparam int WRITE_LAG = LAT_EQ + LAT_FO;
  localparam int MAP_LAG = LAT_EQ + LAT_FO + LAT_BPS;
  localparam int READ_LAG = LAT_ALIGN_DATA - LAT_BPS - 2;
  localparam int ENABLE_LAG = LAT_EQ + LAT_FO + LAT_ALIGN_DATA + 3;
  localparam int EXPECT_DELAY = LAT_TOTAL - MAP_LAG - READ_LAG - 1;
  localparam int ENABLE_STAGE = ENABLE_LAG - MAP_LAG - READ_LAG - 2;

  typedef logic [SKEW_W-1:0] skew_t;
  typedef logic [BACK_W-1:0] back_t;
  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    logic [NUM_LANES-1:0] valid;
    logic [NUM_LANES-1:0] pilot;
  } flags_t;

  typedef enum logic [1:0] {
    FROM_NEWEST,
    FROM_OLDER,
    FROM_HELD
  } source_t;

  typedef struct packed {
    source_t [NUM_LANES-1:0] source;
    logic [NUM_LANES-1:0][LANE_W-1:0] lane;
    logic [NUM_LANES-1:0] allowed;
    logic bad;
  } select_t;

  typedef struct packed {
    logic [NUM_LANES-1:0] allowed;
    logic [NUM_LANES-1:0] valid;
    logic [NUM_LANES-1:0] pilot;
    logic bad;
  } expected_t;

  // clocks since reset
  logic [START_W-1:0] since_reset;
  logic start_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != START_W'(LAT_TOTAL)) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  assign start_ok = since_reset == START_W'(LAT_TOTAL)
      || (out_valid == '0 && (since_reset != '0 || marker));

  // history slot and commit marker
  slot_t slot;
  logic [ENABLE_LAG-1:0] marker_line;
  logic map_marker;
  logic enable_marker;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
      marker_line <= '0;
    end else begin
      slot <= slot + 1'b1;
      marker_line <= {marker_line[ENABLE_LAG-2:0], marker};
    end
  end

  assign map_marker = marker_line[MAP_LAG-1];
  assign enable_marker = marker_line[ENABLE_LAG-1];

  logic [NUM_SC-1:0] lanes_ok;
  logic [NUM_SC-1:0] allowed_ok;

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    // lane flags into the history
    flags_t input_flags;
    flags_t [WRITE_LAG-1:0] write_line;
    flags_t history[SLOTS];

    assign input_flags.valid = {NUM_LANES{in_valid[sc]}};
    assign input_flags.pilot = in_pilot[sc];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_line <= '0;
      end else begin
        write_line <= {write_line[WRITE_LAG-2:0], input_flags};
      end
    end

    // written in every clock, reset included, as the banks of the skew delay are
    always_ff @(posedge clk) begin
      history[slot] <= write_line[WRITE_LAG-1];
    end

    // latest commit as seen by the word being mapped
    logic  commit_seen;
    skew_t commit_old;
    skew_t commit_new;
    back_t commit_age;

    logic  now_seen;
    skew_t now_old;
    skew_t now_new;
    back_t now_age;

    always_comb begin
      if (map_marker) begin
        now_seen = 1'b1;
        now_old  = commit_new;
        now_new  = sc_cfg[sc].skew;
        now_age  = '0;
      end else begin
        now_seen = commit_seen;
        now_old  = commit_old;
        now_new  = commit_new;
        now_age  = commit_age;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        commit_seen <= 1'b0;
        commit_old  <= '0;
        commit_new  <= '0;
        commit_age  <= back_t'(MAX_SKEW_WORDS);
      end else begin
        commit_seen <= now_seen;
        commit_old  <= now_old;
        commit_new  <= now_new;
        if (now_age != back_t'(MAX_SKEW_WORDS)) begin
          commit_age <= now_age + 1'b1;
        end else begin
          commit_age <= now_age;
        end
      end
    end

    // Output position p of the word, counted from the commit word, carries symbol p - d_old while
    // p < d_old and symbol p - d_new after that, and only symbols of the commit word onward.
    logic [NUM_LANES-1:0] old_lane;
    logic [NUM_LANES-1:0] allowed;
    back_t [NUM_LANES-1:0] back;
    logic [NUM_LANES-1:0][LANE_W-1:0] source_lane;

    always_comb begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        position_t position;
        skew_t lane_skew;
        position = position_t'({now_age, LANE_W'(lane)});
        old_lane[lane] = position < position_t'(now_old);
        lane_skew = old_lane[lane] ? now_old : now_new;
        allowed[lane] = now_seen && (old_lane[lane] || position >= position_t'(now_new));
        back[lane] = back_t'((position_t'(lane_skew) + position_t'(NUM_LANES - 1 - lane)) >> LANE_W);
        source_lane[lane] = LANE_W'(lane) - LANE_W'(lane_skew);
      end
    end

    // The newest source word of the output word and the one before it are read, and the newest
    // of the previous output word is kept. The old lanes of the word that switches skew take the
    // kept word and the others one of the two read now. A lane whose source word is not in the
    // register it takes is flagged.
    back_t newest_back;
    back_t last_newest_back;
    select_t select;
    logic [NUM_LANES-1:0] misread;

    assign newest_back = back[NUM_LANES-1];

    always_comb begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (old_lane[lane] && !old_lane[NUM_LANES-1]) begin
          select.source[lane] = FROM_HELD;
          misread[lane] = back[lane] != last_newest_back + 1'b1;
        end else if (back[lane] == newest_back) begin
          select.source[lane] = FROM_NEWEST;
          misread[lane] = 1'b0;
        end else begin
          select.source[lane] = FROM_OLDER;
          misread[lane] = back[lane] != newest_back + 1'b1;
        end
      end
      select.lane = source_lane;
      select.allowed = allowed;
      select.bad = |(allowed & misread);
    end

    back_t   [READ_LAG-1:0] back_line;
    select_t [  READ_LAG:0] select_line;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_newest_back <= '0;
        back_line <= '0;
        select_line <= '0;
      end else begin
        last_newest_back <= newest_back;
        back_line <= {back_line[READ_LAG-2:0], newest_back};
        select_line <= {select_line[READ_LAG-1:0], select};
      end
    end

    // source reads
    slot_t   newest_slot;
    flags_t  read_newest;
    flags_t  read_older;
    flags_t  read_held;
    select_t selected;

    assign newest_slot = slot - slot_t'(MAP_LAG + READ_LAG - WRITE_LAG)
        - slot_t'(back_line[READ_LAG-1]);
    assign selected = select_line[READ_LAG];

    always_ff @(posedge clk) begin
      read_newest <= history[newest_slot];
      read_older  <= history[newest_slot-slot_t'(1)];
      read_held   <= read_newest;
    end

    // expected lanes, with the enable committed up to the output word
    expected_t expected_now;
    expected_t [EXPECT_DELAY-1:0] expected_line;
    expected_t expected;
    logic enable_active;
    logic enable_now;
    logic [NUM_LANES-1:0] enable_mask;

    always_comb begin
      expected_now = '0;
      expected_now.bad = selected.bad;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        flags_t source;
        case (selected.source[lane])
          FROM_NEWEST: source = read_newest;
          FROM_HELD: source = read_held;
          default: source = read_older;
        endcase
        expected_now.allowed[lane] = selected.allowed[lane];
        expected_now.valid[lane]   = selected.allowed[lane] && source.valid[selected.lane[lane]];
        expected_now.pilot[lane]   = source.pilot[selected.lane[lane]];
      end
    end

    assign enable_now  = enable_marker ? sc_cfg[sc].enable : enable_active;
    assign enable_mask = {NUM_LANES{enable_now}};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        enable_active <= 1'b0;
        expected_line <= '0;
      end else begin
        enable_active <= enable_now;
        expected_line <= {expected_line[EXPECT_DELAY-2:0], expected_now};
        expected_line[ENABLE_STAGE+1].allowed <= expected_line[ENABLE_STAGE].allowed & enable_mask;
        expected_line[ENABLE_STAGE+1].valid <= expected_line[ENABLE_STAGE].valid & enable_mask;
      end
    end

    assign expected = expected_line[EXPECT_DELAY-1];
    assign lanes_ok[sc] = !expected.bad && out_valid[sc] == expected.valid
        && (out_valid[sc] & (out_pilot[sc] ^ expected.pilot)) == '0;

    assign allowed_ok[sc] = (out_valid[sc] & ~expected.allowed) == '0;

`ifndef FORMAL
    lanes_on_time :
    assert property (@(posedge clk) disable iff (!rst_n) lanes_ok[sc])
    else
      $error(
          "subcarrier %0d: out_valid %b out_pilot %b, expected %b %b, misread %b",
          sc,
          out_valid[sc],
          out_pilot[sc],
          expected.valid,
          expected.pilot,
          expected.bad
      );

    lanes_allowed :
    assert property (@(posedge clk) disable iff (!rst_n) allowed_ok[sc])
    else
      $error(
          "subcarrier %0d: out_valid %b outside the allowed lanes %b",
          sc,
          out_valid[sc],
          expected.allowed
      );
`endif
  end

`ifdef FORMAL_LATENCY_LANES
  assert property (@(posedge clk) !rst_n || &lanes_ok);
`elsif FORMAL_LATENCY_ALLOWED
  assert property (@(posedge clk) !rst_n || &allowed_ok);
`elsif FORMAL_LATENCY_START
  assert property (@(posedge clk) !rst_n || start_ok);
`elsif FORMAL
`else
  quiet_start :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset != START_W'(LAT_TOTAL) |-> start_ok)
  else $error("out_valid %h or marker %b in clock %0d after reset", out_valid, marker, since_reset);
`endif

endmodule

bind mh_cpr mh_cpr_latency_formal #(
    .NUM_SC(NUM_SC)
) u_mh_cpr_latency_formal (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_pilot (in_pilot),
    .out_valid(out_valid),
    .out_pilot(out_pilot),
    .marker   (commit_marker),
    .sc_cfg   (cfg_bus.sc)
);
