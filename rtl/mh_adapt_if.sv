interface mh_adapt_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  // acquiring is high while a subcarrier adapts in CMA
  // restore pulses for one clock after CMA ends, after a coefficient load and after a re-seed
  logic [NUM_SC-1:0] acquiring;
  logic [NUM_SC-1:0] restore;

  modport source(output acquiring, output restore);
  modport sink(input acquiring, input restore);

endinterface
