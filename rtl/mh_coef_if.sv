interface mh_coef_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  coef_set_t [NUM_SC-1:0] coef;

  modport source(output coef);
  modport sink(input coef);

endinterface
