interface mh_phase_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  logic [NUM_SC-1:0][NUM_LANES-1:0] lane_valid;
  lane_phase_t [NUM_SC-1:0] phase;
  logic [NUM_SC-1:0][NUM_LANES-1:0][QUAL_W-1:0] quality;
  logic [NUM_SC-1:0][NUM_LANES-1:0][TAG_W-1:0] tag;
  logic [NUM_SC-1:0][NUM_LANES-1:0] pilot;
  logic [NUM_SC-1:0] restart;
  logic marker;

  modport source(
      output lane_valid,
      output phase,
      output quality,
      output tag,
      output pilot,
      output restart,
      output marker
  );
  modport sink(
      input lane_valid,
      input phase,
      input quality,
      input tag,
      input pilot,
      input restart,
      input marker
  );

endinterface
