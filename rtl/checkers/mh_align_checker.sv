module mh_align_checker
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              block_valid,
    input logic [ TAG_W-1:0] block_tag,
    input logic              block_marker,
    input logic [SKEW_W-1:0] skew,

    input logic      [NUM_LANES-1:0]            in_valid,
    input logic      [NUM_LANES-1:0]            in_pilot,
    input logic      [NUM_LANES-1:0][TAG_W-1:0] in_tag,
    input sym_pair_t                            in_data,

    input logic [NUM_LANES-1:0]            phase_valid,
    input logic [NUM_LANES-1:0][TAG_W-1:0] phase_tag,
    input logic [NUM_LANES-1:0]            phase_pilot,

    input logic      [NUM_LANES-1:0]            out_valid,
    input logic      [NUM_LANES-1:0]            out_pilot,
    input logic      [NUM_LANES-1:0][TAG_W-1:0] out_tag,
    input sym_pair_t                            out_data
);

  localparam int HISTORY = 64;
  localparam int HISTORY_W = $clog2(HISTORY);
  localparam int DATA_IN = LAT_EQ + LAT_FO;
  localparam int BLOCK_IN = DATA_IN + LAT_BPS;
  localparam int PHASE_OUT = BLOCK_IN + LAT_ALIGN_PHASE;
  localparam int DATA_OUT = DATA_IN + LAT_ALIGN_DATA;

  typedef logic signed [31:0] count_t;

  // word numbers since reset and the latest commit
  count_t clock_count;
  logic commit_seen;
  count_t commit_word;
  count_t skew_old;
  count_t skew_new;

  logic block_history[HISTORY];
  logic [NUM_LANES-1:0] valid_history[HISTORY];
  logic [NUM_LANES-1:0] pilot_history[HISTORY];
  sym_pair_t data_history[HISTORY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clock_count <= '0;
      commit_seen <= 1'b0;
      commit_word <= '0;
      skew_old <= '0;
      skew_new <= '0;
    end else begin
      clock_count <= clock_count + 1;
      if (block_marker) begin
        commit_seen <= 1'b1;
        commit_word <= clock_count - BLOCK_IN;
        skew_old <= skew_new;
        skew_new <= count_t'(skew);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clock_count >= DATA_IN) begin
      valid_history[HISTORY_W'(clock_count-DATA_IN)] <= in_valid;
      pilot_history[HISTORY_W'(clock_count-DATA_IN)] <= in_pilot;
      data_history[HISTORY_W'(clock_count-DATA_IN)]  <= in_data;
    end
    if (clock_count >= BLOCK_IN) begin
      block_history[HISTORY_W'(clock_count-BLOCK_IN)] <= block_valid;
    end
  end

  // symbol that an output position must carry, after the commit rule
  function automatic count_t source_symbol(count_t position);
    if (position < 4 * commit_word + skew_old) return position - skew_old;
    return position - skew_new;
  endfunction

  function automatic logic position_allowed(count_t position);
    count_t symbol;
    symbol = source_symbol(position);
    if (!commit_seen || symbol < 0) return 1'b0;
    return (position < 4 * commit_word + skew_old) || (symbol >= 4 * commit_word);
  endfunction

  // phase output
  count_t phase_word;
  count_t phase_symbol[NUM_LANES];
  logic [NUM_LANES-1:0] phase_expected;
  logic [NUM_LANES-1:0] phase_tag_ok;
  logic [NUM_LANES-1:0] phase_pilot_ok;
  count_t phase_last;
  logic phase_order_ok;

  assign phase_word = clock_count - PHASE_OUT;

  always_comb begin
    count_t last;
    last = phase_last;
    phase_order_ok = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      phase_symbol[lane] = source_symbol(4 * phase_word + lane);
      phase_expected[lane] = position_allowed(4 * phase_word + lane) &&
          block_history[HISTORY_W'(phase_symbol[lane]>>>2)];
      phase_tag_ok[lane] = phase_tag[lane] == TAG_W'(phase_symbol[lane] >>> 2);
      phase_pilot_ok[lane] = phase_pilot[lane]
          == pilot_history[HISTORY_W'(phase_symbol[lane]>>>2)][phase_symbol[lane][1:0]];
      if (phase_valid[lane]) begin
        if (phase_symbol[lane] <= last) phase_order_ok = 1'b0;
        last = phase_symbol[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_last <= -1;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (phase_valid[lane]) phase_last <= phase_symbol[lane];
      end
    end
  end

  // data output
  count_t data_word;
  count_t data_symbol[NUM_LANES];
  logic [NUM_LANES-1:0] data_expected;
  logic [NUM_LANES-1:0] data_content_ok;
  logic [NUM_LANES-1:0] data_pilot;
  count_t data_last;
  logic data_order_ok;

  assign data_word = clock_count - DATA_OUT;

  always_comb begin
    count_t last;
    last = data_last;
    data_order_ok = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [HISTORY_W-1:0] entry;
      logic [1:0] source_lane;
      data_symbol[lane] = source_symbol(4 * data_word + lane);
      entry = HISTORY_W'(data_symbol[lane] >>> 2);
      source_lane = data_symbol[lane][1:0];
      data_expected[lane] = position_allowed(4 * data_word + lane) &&
          valid_history[entry][source_lane];
      data_pilot[lane] = position_allowed(4 * data_word + lane) &&
          pilot_history[entry][source_lane];
      data_content_ok[lane] = out_tag[lane] == TAG_W'(data_symbol[lane] >>> 2)
          && out_pilot[lane] == pilot_history[entry][source_lane];
      for (int pol = 0; pol < NUM_POL; pol++) begin
        if (out_data[pol][lane] != data_history[entry][pol][source_lane])
          data_content_ok[lane] = 1'b0;
      end
      if (out_valid[lane]) begin
        if (data_symbol[lane] <= last) data_order_ok = 1'b0;
        last = data_symbol[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_last <= -1;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (out_valid[lane]) data_last <= data_symbol[lane];
      end
    end
  end

  // the tag of every word entering is its word number
  a_block_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      clock_count >= BLOCK_IN |-> block_tag == TAG_W'(clock_count - BLOCK_IN));

  a_data_in_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      clock_count >= DATA_IN |-> in_tag == {NUM_LANES{TAG_W'(clock_count - DATA_IN)}});

  // a lane is valid exactly when its source symbol was valid and the commit rule allows it
  a_phase_valid :
  assert property (@(posedge clk) disable iff (!rst_n) phase_valid == phase_expected);

  a_phase_tag :
  assert property (@(posedge clk) disable iff (!rst_n) (phase_valid & ~phase_tag_ok) == '0);

  // each lane of the phase carries the pilot strobe of its own symbol
  a_phase_pilot :
  assert property (@(posedge clk) disable iff (!rst_n) (phase_valid & ~phase_pilot_ok) == '0);

  a_data_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == data_expected);

  a_data_content :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid & ~data_content_ok) == '0);

  // the strobe of an invalid symbol is carried too, and a lane the skew rule leaves empty has none
  a_data_pilot :
  assert property (@(posedge clk) disable iff (!rst_n) out_pilot == data_pilot);

  // symbols leave in order, so none is delivered twice across a skew change
  a_phase_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) phase_order_ok);

  a_data_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) data_order_ok);

endmodule

bind mh_align_sc mh_align_checker u_align_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .block_valid (block_valid),
    .block_tag   (block_tag),
    .block_marker(block_marker),
    .skew        (skew),
    .in_valid    (in_valid),
    .in_pilot    (in_pilot),
    .in_tag      (in_tag),
    .in_data     (in_data),
    .phase_valid (phase_valid),
    .phase_tag   (phase_tag),
    .phase_pilot (phase_pilot),
    .out_valid   (out_valid),
    .out_pilot   (out_pilot),
    .out_tag     (out_tag),
    .out_data    (out_data)
);
