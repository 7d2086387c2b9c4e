interface mh_sym_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  logic [NUM_SC-1:0][NUM_LANES-1:0] lane_valid;
  logic [NUM_SC-1:0][NUM_LANES-1:0] pilot;
  logic [NUM_SC-1:0][NUM_LANES-1:0][TAG_W-1:0] tag;
  sym_pair_t [NUM_SC-1:0] data;
  logic marker;

  modport source(output lane_valid, output pilot, output tag, output data, output marker);
  modport sink(input lane_valid, input pilot, input tag, input data, input marker);

endinterface
