interface mh_sample_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  logic [NUM_SC-1:0] valid;
  logic [NUM_SC-1:0][NUM_LANES-1:0] pilot;
  sample_pair_t [NUM_SC-1:0] samples;
  logic marker;

  modport source(output valid, output pilot, output samples, output marker);
  modport sink(input valid, input pilot, input samples, input marker);

endinterface
