interface mh_bps_if
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
);

  logic [NUM_SC-1:0] valid;
  logic [NUM_SC-1:0][INDEX_W-1:0] index;
  logic [NUM_SC-1:0][QUAL_W-1:0] quality;
  logic [NUM_SC-1:0][TAG_W-1:0] tag;
  logic marker;

  modport source(output valid, output index, output quality, output tag, output marker);
  modport sink(input valid, input index, input quality, input tag, input marker);

endinterface
