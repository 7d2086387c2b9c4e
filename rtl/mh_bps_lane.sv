module mh_bps_lane
  import mh_pkg::*;
#(
    localparam int NUM_COMP = 2
) (
    input logic clk,
    input logic rst_n,

    input logic signed [ROT_W-1:0] rotated     [NUM_POL][NUM_LANES][NUM_COMP],
    input logic                    square_valid,

    output logic [QUAL_W-1:0] window_sum
);

  localparam int ERR_W = $clog2(BPS_ERR_MAX + 1);
  localparam int SQUARE_W = 2 * ERR_W;
  localparam int SYMBOL_SUM_W = SQUARE_W + 2;
  localparam int HALF_W = BPS_DIST_W + 1;
  localparam int OFFSET_W = BPS_DIST_W + 2;
  localparam int STEP_W = OFFSET_W + 1;
  localparam int OFFSET_DEPTH = BPS_WINDOW_BLOCKS - 1;

  localparam logic signed [ROT_W-1:0] THRESHOLD = ROT_W'(QAM_THRESHOLD);
  localparam logic signed [ROT_W:0] INNER = (ROT_W + 1)'(QAM_UNIT);
  localparam logic signed [ROT_W:0] OUTER = (ROT_W + 1)'(QAM_CORNER);

  function automatic logic [ERR_W-1:0] error_magnitude(input logic signed [ROT_W-1:0] value);
    logic signed [ROT_W:0] level;
    logic signed [ROT_W:0] error;
    logic [ROT_W:0] magnitude;
    if (value < -THRESHOLD) level = -OUTER;
    else if (value < 0) level = -INNER;
    else if (value < THRESHOLD) level = INNER;
    else level = OUTER;
    error = (ROT_W + 1)'(value) - level;
    magnitude = error < 0 ? -error : error;
    if (magnitude > (ROT_W + 1)'(BPS_ERR_MAX)) return ERR_W'(BPS_ERR_MAX);
    return magnitude[ERR_W-1:0];
  endfunction

  logic [ERR_W-1:0] error[NUM_POL][NUM_LANES][NUM_COMP];
  logic [SQUARE_W-1:0] square[NUM_POL][NUM_LANES][NUM_COMP];
  logic [SYMBOL_SUM_W-1:0] symbol_sum[NUM_LANES];
  logic [BPS_DIST_W-1:0] distance[NUM_LANES];
  logic [1:0][HALF_W-1:0] half_sum;
  logic [HALF_W-1:0] late_half;
  logic [OFFSET_W-1:0] offset_sum[OFFSET_DEPTH];
  logic signed [STEP_W-1:0] step;

  // slicer error and its square
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int comp = 0; comp < NUM_COMP; comp++) begin
          error[pol][lane][comp] <= error_magnitude(rotated[pol][lane][comp]);
          square[pol][lane][comp] <= SQUARE_W'(error[pol][lane][comp]) *
              SQUARE_W'(error[pol][lane][comp]);
        end
      end
    end
  end

  // symbol distances of both polarizations
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      symbol_sum[lane] = '0;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int comp = 0; comp < NUM_COMP; comp++) begin
          symbol_sum[lane] = symbol_sum[lane] + SYMBOL_SUM_W'(square[pol][lane][comp]);
        end
      end
      distance[lane] = symbol_sum[lane][BPS_DIST_SHIFT+:BPS_DIST_W];
    end
  end

  // half-block sums, zero for invalid words
  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      if (!rst_n || !square_valid) begin
        half_sum[half] <= '0;
      end else begin
        half_sum[half] <= HALF_W'(distance[2*half]) + HALF_W'(distance[2*half+1]);
      end
    end
  end

  // Running window over the last 8 offset blocks, each the second half of one block and the first
  // half of the next. The sum and every stored term must clear together on rst_n, or the
  // recursion stays wrong until the next reset. step is formed a clock early to leave a single
  // three-input add in the update.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_half <= '0;
      offset_sum <= '{default: '0};
      step <= '0;
      window_sum <= '0;
    end else begin
      late_half <= half_sum[1];
      offset_sum[0] <= OFFSET_W'(late_half) + OFFSET_W'(half_sum[0]);
      for (int depth = 1; depth < OFFSET_DEPTH; depth++) begin
        offset_sum[depth] <= offset_sum[depth-1];
      end
      step <= STEP_W'(half_sum[1]) - STEP_W'(offset_sum[OFFSET_DEPTH-1]);
      window_sum <= window_sum + QUAL_W'(step) + QUAL_W'(half_sum[0]);
    end
  end

endmodule
