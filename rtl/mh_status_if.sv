interface mh_status_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  logic fo_locked;
  logic signed [FREQ_W-1:0] fo_freq;
  logic phase_valid;
  logic [2:0] reference_sc;
  logic [NUM_SC-1:0][MODE_W-1:0] mode;
  logic [NUM_SC-1:0] acquiring;
  logic [NUM_SC-1:0] tracking;
  logic [NUM_SC-1:0] failed;
  logic [NUM_SC-1:0][NUM_POL-1:0] pilot_sync;
  logic [NUM_SC-1:0][SNR_W-1:0] snr;
  logic [NUM_SC-1:0][WEIGHT_W-1:0] weight;
  logic [NUM_SC-1:0][PHASE_W-1:0] offset;
  logic [NUM_SC-1:0] slip;
  logic [NUM_SC-1:0] reseed;
  coef_set_t [NUM_SC-1:0] coef;

  modport fo(output fo_locked, output fo_freq);
  modport wavg(
      output phase_valid,
      output reference_sc,
      output failed,
      output snr,
      output weight,
      output offset
  );
  modport slice(output pilot_sync, output slip);
  modport adapt(output mode, output acquiring, output tracking, output reseed, output coef);
  modport csr(
      input fo_locked,
      input fo_freq,
      input phase_valid,
      input reference_sc,
      input mode,
      input acquiring,
      input tracking,
      input failed,
      input pilot_sync,
      input snr,
      input weight,
      input offset,
      input slip,
      input reseed,
      input coef
  );

endinterface
