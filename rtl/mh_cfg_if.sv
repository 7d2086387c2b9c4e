interface mh_cfg_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  sc_cfg_t [NUM_SC-1:0] sc;
  fo_cfg_t fo;
  // read by the averaging, which is not built in this release
  /* verilator lint_off UNUSEDSIGNAL */
  cpr_cfg_t cpr;
  /* verilator lint_on UNUSEDSIGNAL */
  adapt_cfg_t adapt;
  coef_set_t [NUM_SC-1:0] coef;
  logic [NUM_SC-1:0] load;

  modport source(output sc, output fo, output cpr, output adapt, output coef, output load);
  modport sink(input sc, input fo, input cpr, input adapt, input coef, input load);

endinterface
