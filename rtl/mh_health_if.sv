interface mh_health_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  logic [NUM_SC-1:0] failed;
  logic [NUM_SC-1:0][PHASE_W-1:0] offset;

  modport source(output failed, output offset);
  modport sink(input failed, input offset);

endinterface
