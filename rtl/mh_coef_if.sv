interface mh_coef_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  coef_set_t [NUM_SC-1:0] coef;
  coef_pair_set_t [NUM_SC-1:0] pair;

  modport source(output coef, output pair);
  modport sink(input coef, input pair);

endinterface
