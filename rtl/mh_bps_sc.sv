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
  localparam int ZERO_PHASE = NUM_TEST_PHASES / 2;
  localparam int NUM_COMP = 2;

  if (NUM_STAGES + LOOK_AHEAD != LAT_BPS) begin : g_latency_error
    $error(
        "mh_bps_sc: %0d stages and %0d blocks of look-ahead do not add up to LAT_BPS",
        NUM_STAGES,
        LOOK_AHEAD
    );
  end

  logic [LAT_BPS:1] valid_line;
  logic [LAT_BPS:1][TAG_W-1:0] tag_line;
  logic signed [ROT_W-1:0] rotated[NUM_TEST_PHASES][NUM_POL][NUM_LANES][NUM_COMP];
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

  // Phases +t and -t are rotated together from shared products. Index 8 (zero) and index 0 (the
  // far end of the quarter turn) have no partner and are rotated alone.
  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      for (genvar phase = ZERO_PHASE; phase < NUM_TEST_PHASES; phase++) begin : g_rotate
        if (phase == ZERO_PHASE) begin : g_single
          logic signed [ROT_W-1:0] zero_re[1];
          logic signed [ROT_W-1:0] zero_im[1];
          logic signed [ROT_W-1:0] edge_re[1];
          logic signed [ROT_W-1:0] edge_im[1];

          mh_bps_rotate #(
              .PHASE_INDEX(ZERO_PHASE)
          ) u_zero (
              .clk       (clk),
              .symbol    (in_word[pol][lane]),
              .rotated_re(zero_re),
              .rotated_im(zero_im)
          );

          mh_bps_rotate #(
              .PHASE_INDEX(0)
          ) u_edge (
              .clk       (clk),
              .symbol    (in_word[pol][lane]),
              .rotated_re(edge_re),
              .rotated_im(edge_im)
          );

          assign rotated[ZERO_PHASE][pol][lane] = '{zero_re[0], zero_im[0]};
          assign rotated[0][pol][lane] = '{edge_re[0], edge_im[0]};
        end else begin : g_pair
          logic signed [ROT_W-1:0] pair_re[2];
          logic signed [ROT_W-1:0] pair_im[2];

          mh_bps_rotate #(
              .PHASE_INDEX(phase),
              .MIRROR     (1'b1)
          ) u_pair (
              .clk       (clk),
              .symbol    (in_word[pol][lane]),
              .rotated_re(pair_re),
              .rotated_im(pair_im)
          );

          assign rotated[phase][pol][lane] = '{pair_re[0], pair_im[0]};
          assign rotated[NUM_TEST_PHASES-phase][pol][lane] = '{pair_re[1], pair_im[1]};
        end
      end
    end
  end

  // window sums of the test phases
  for (genvar phase = 0; phase < NUM_TEST_PHASES; phase++) begin : g_phase
    mh_bps_lane u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .rotated     (rotated[phase]),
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
