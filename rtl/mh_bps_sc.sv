module mh_bps_sc
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  in_valid,
    input logic      [TAG_W-1:0] in_tag,
    input sym_pair_t             in_word,

    output logic               out_valid,
    output logic [  TAG_W-1:0] out_tag,
    output logic [INDEX_W-1:0] out_index,
    output logic [ QUAL_W-1:0] out_quality
);

  // rotate, error, square, half sums, window, two compare levels
  localparam int NUM_STAGES = 7;
  localparam int SQUARE_STAGE = 3;
  localparam int LOOK_AHEAD = BPS_WINDOW_BLOCKS / 2;

  if (NUM_STAGES + LOOK_AHEAD != LAT_BPS) begin : g_latency_error
    $error(
        "mh_bps_sc: %0d stages and %0d blocks of look-ahead do not add up to LAT_BPS",
        NUM_STAGES,
        LOOK_AHEAD
    );
  end

  logic [LAT_BPS:1] valid_line;
  logic [LAT_BPS:1][TAG_W-1:0] tag_line;
  logic [NUM_TEST_PHASES-1:0][QUAL_W-1:0] window_sum;

  // block valid and tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
      tag_line   <= '0;
    end else begin
      valid_line <= {valid_line[LAT_BPS-1:1], in_valid};
      tag_line   <= {tag_line[LAT_BPS-1:1], in_tag};
    end
  end

  assign out_valid = valid_line[LAT_BPS];
  assign out_tag   = tag_line[LAT_BPS];

  // window sums of the test phases
  for (genvar phase = 0; phase < NUM_TEST_PHASES; phase++) begin : g_phase
    mh_bps_lane #(
        .PHASE_INDEX(phase)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .word        (in_word),
        .square_valid(valid_line[SQUARE_STAGE]),
        .window_sum  (window_sum[phase])
    );
  end

  mh_bps_argmin u_argmin (
      .clk       (clk),
      .rst_n     (rst_n),
      .window_sum(window_sum),
      .index     (out_index),
      .quality   (out_quality)
  );

endmodule
