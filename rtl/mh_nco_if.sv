interface mh_nco_if
  import mh_pkg::*;
();

  // the adaptation reads lane 0 and the lock flag only
  /* verilator lint_off UNUSEDSIGNAL */
  lane_phase_t phase;
  logic locked;
  logic signed [FREQ_W-1:0] freq;
  /* verilator lint_on UNUSEDSIGNAL */

  modport source(output phase, output locked, output freq);
  modport sink(input phase, input locked, input freq);

endinterface
