interface mh_cfg_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  sc_cfg_t [NUM_SC-1:0] sc;
  fo_cfg_t fo;
  cpr_cfg_t cpr;
  adapt_cfg_t adapt;
  coef_set_t [NUM_SC-1:0] coef;
  logic [NUM_SC-1:0] load;

  modport source(output sc, output fo, output cpr, output adapt, output coef, output load);
  modport sink(input sc, input fo, input cpr, input adapt, input coef, input load);

endinterface
