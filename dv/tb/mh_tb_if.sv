interface mh_tb_if;
  import mh_pkg::*;

  logic clk;
  logic rst_n;
  logic presetn;
  logic checks_on;

  logic [NUM_SC_MAX-1:0] in_valid;
  logic [NUM_SC_MAX-1:0][NUM_LANES-1:0] in_pilot;
  logic [NUM_SC_MAX-1:0][NUM_POL-1:0][SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] in_i;
  logic [NUM_SC_MAX-1:0][NUM_POL-1:0][SAMPLES_PER_WORD-1:0][SAMPLE_W-1:0] in_q;

  logic [NUM_SC_MAX-1:0][NUM_LANES-1:0] out_valid;
  logic [NUM_SC_MAX-1:0][NUM_LANES-1:0] out_pilot;
  logic [NUM_SC_MAX-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_i;
  logic [NUM_SC_MAX-1:0][NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_q;
  logic [NUM_SC_MAX-1:0][NUM_POL-1:0][NUM_LANES-1:0][HARD_W-1:0] out_hard;

  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  // probes of the applied NCO phase, the averaging and the pilot logic
  lane_phase_t nco_phase;
  lane_phase_t common_phase;
  logic [NUM_SC_MAX-1:0][WEIGHT_W+3:0] weight;
  logic weights_zero;
  logic [NUM_SC_MAX-1:0] failed;
  logic [NUM_SC_MAX-1:0][PHASE_W-1:0] offset;
  logic [2:0] reference_sc;
  logic [NUM_SC_MAX-1:0][NUM_POL-1:0][1:0] correction;
  logic [NUM_SC_MAX-1:0][NUM_POL-1:0] pilot_sync;

endinterface
