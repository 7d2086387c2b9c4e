interface mh_coef_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  coef_set_t [NUM_SC-1:0] coef;
  // read by the equalizer once it uses three multiplies per product
  /* verilator lint_off UNUSEDSIGNAL */
  coef_pair_set_t [NUM_SC-1:0] pair;
  /* verilator lint_on UNUSEDSIGNAL */

  modport source(output coef, output pair);
  modport sink(input coef, input pair);

endinterface
