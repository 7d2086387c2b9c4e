module mh_phase_delay
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX,
    parameter int DEPTH  = LAT_WAVG
) (
    input logic              clk,
    input logic              rst_n,
          mh_phase_if.sink   in_if,
          mh_phase_if.source out_if
);

  typedef struct packed {
    logic [NUM_SC-1:0][NUM_LANES-1:0] lane_valid;
    lane_phase_t [NUM_SC-1:0] phase;
    logic [NUM_SC-1:0][NUM_LANES-1:0][QUAL_W-1:0] quality;
    logic [NUM_SC-1:0][NUM_LANES-1:0][TAG_W-1:0] tag;
    logic [NUM_SC-1:0] restart;
    logic marker;
  } phase_word_t;

  phase_word_t stage[DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < DEPTH; index++) stage[index] <= '0;
    end else begin
      stage[0] <= '{
          lane_valid: in_if.lane_valid,
          phase: in_if.phase,
          quality: in_if.quality,
          tag: in_if.tag,
          restart: in_if.restart,
          marker: in_if.marker
      };
      for (int index = 1; index < DEPTH; index++) stage[index] <= stage[index-1];
    end
  end

  assign out_if.lane_valid = stage[DEPTH-1].lane_valid;
  assign out_if.phase = stage[DEPTH-1].phase;
  assign out_if.quality = stage[DEPTH-1].quality;
  assign out_if.tag = stage[DEPTH-1].tag;
  assign out_if.restart = stage[DEPTH-1].restart;
  assign out_if.marker = stage[DEPTH-1].marker;

endmodule
