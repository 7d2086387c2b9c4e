interface mh_adapt_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  // acquiring is high while a subcarrier adapts in CMA
  // restore pulses for one clock after CMA ends, after a coefficient load and after a re-seed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SC-1:0] acquiring;
  logic [NUM_SC-1:0] restore;
  /* verilator lint_on UNUSEDSIGNAL */

  modport source(output acquiring, output restore);
  modport sink(input acquiring, input restore);

endinterface
