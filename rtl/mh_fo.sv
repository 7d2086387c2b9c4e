module mh_fo
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    mh_sym_if.sink    in_if,
    mh_cfg_if.sink    cfg_if,
    mh_health_if.sink health_if,
    mh_sym_if.source  out_if,
    mh_nco_if.source  nco_if,
    mh_status_if.fo   status_if
);

  localparam int PART_W = FD_TERM_W + 3;
  localparam int PHASE_DELAY = LAT_FO + 1;
  localparam int LAG_DELAY = 9;

  // Pipeline clocks counted from the clock in which a word is at the input of mh_fo. The
  // configuration is latched when the marker reaches the stage that uses it.
  localparam int MARKER_DEPTH = 10;
  localparam int ENABLE_STAGE = 5;
  localparam int GAIN_STAGE = 9;
  localparam int LOCK_STAGE = 10;

  logic [MARKER_DEPTH:1] marker_pipe;
  logic [LAT_FO-1:0][NUM_SC-1:0][NUM_LANES-1:0] valid_pipe;
  logic [LAT_FO-1:0][NUM_SC-1:0][NUM_LANES-1:0] pilot_pipe;
  logic [LAT_FO-1:0][NUM_SC-1:0][NUM_LANES-1:0][TAG_W-1:0] tag_pipe;

  logic [NUM_SC-1:0] enable;
  logic [GAIN_W-1:0] acq_kp;
  logic [GAIN_W-1:0] acq_ki;
  logic [GAIN_W-1:0] trk_kp;
  logic [GAIN_W-1:0] trk_ki;
  logic [LOCK_BAND_W-1:0] lock_band;
  logic [LOCK_COUNT_W-1:0] lock_count;

  lane_phase_t nco_phase;
  lane_phase_t [PHASE_DELAY-1:0] phase_pipe;
  phasor_t [NUM_LANES-1:0] phasor;
  logic locked;
  logic signed [FREQ_W-1:0] freq;

  // word side information
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_pipe <= '0;
      valid_pipe <= '0;
      pilot_pipe <= '0;
      tag_pipe <= '0;
    end else begin
      marker_pipe <= {marker_pipe[MARKER_DEPTH-1:1], in_if.marker};
      valid_pipe <= {valid_pipe[LAT_FO-2:0], in_if.lane_valid};
      pilot_pipe <= {pilot_pipe[LAT_FO-2:0], in_if.pilot};
      tag_pipe <= {tag_pipe[LAT_FO-2:0], in_if.tag};
    end
  end

  assign out_if.marker = marker_pipe[LAT_FO];
  assign out_if.lane_valid = valid_pipe[LAT_FO-1];
  assign out_if.pilot = pilot_pipe[LAT_FO-1];
  assign out_if.tag = tag_pipe[LAT_FO-1];

  // configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= '0;
      acq_kp <= '0;
      acq_ki <= '0;
      trk_kp <= '0;
      trk_ki <= '0;
      lock_band <= '0;
      lock_count <= '0;
    end else begin
      if (marker_pipe[ENABLE_STAGE]) begin
        for (int sc = 0; sc < NUM_SC; sc++) enable[sc] <= cfg_if.sc[sc].enable;
      end
      if (marker_pipe[GAIN_STAGE]) begin
        acq_kp <= cfg_if.fo.acq_kp;
        acq_ki <= cfg_if.fo.acq_ki;
        trk_kp <= cfg_if.fo.trk_kp;
        trk_ki <= cfg_if.fo.trk_ki;
      end
      if (marker_pipe[LOCK_STAGE]) begin
        lock_band  <= cfg_if.fo.lock_band;
        lock_count <= cfg_if.fo.lock_count;
      end
    end
  end

  // lane phasors
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    mh_phasor u_phasor (
        .clk   (clk),
        .phase (nco_phase[lane]),
        .phasor(phasor[lane])
    );
  end

  // applied phase travels with the word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_pipe <= '0;
    end else begin
      phase_pipe <= {phase_pipe[PHASE_DELAY-2:0], nco_phase};
    end
  end

  assign nco_if.phase = phase_pipe[PHASE_DELAY-1];
  assign nco_if.locked = locked;
  assign nco_if.freq = freq;
  assign status_if.fo_locked = locked;
  assign status_if.fo_freq = freq;

  // derotation and detection per subcarrier
  logic [NUM_SC-1:0] part_valid;
  logic signed [PART_W-1:0] part_re[NUM_SC];
  logic signed [PART_W-1:0] part_im[NUM_SC];

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    mh_fo_derotator u_derotator (
        .clk     (clk),
        .in_data (in_if.data[sc]),
        .phasor  (phasor),
        .out_data(out_if.data[sc])
    );

    mh_fo_detector u_detector (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_pipe[LAT_FO-1][sc]),
        .in_data  (out_if.data[sc]),
        .long_lag (locked),
        .out_valid(part_valid[sc]),
        .out_re   (part_re[sc]),
        .out_im   (part_im[sc])
    );
  end

  // Failed subcarriers are dropped using the lock flag of this clock, which is the state after the
  // word six places before the one being summed.
  logic sum_valid;
  logic signed [FD_SUM_W-1:0] sum_re;
  logic signed [FD_SUM_W-1:0] sum_im;

  logic [NUM_SC-1:0] included;

  assign included = part_valid & enable & ~(health_if.failed &{NUM_SC{locked}});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= |included;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [FD_SUM_W-1:0] total_re;
    logic signed [FD_SUM_W-1:0] total_im;
    total_re = '0;
    total_im = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (included[sc]) begin
        total_re = total_re + FD_SUM_W'(part_re[sc]);
        total_im = total_im + FD_SUM_W'(part_im[sc]);
      end
    end
    sum_re <= total_re;
    sum_im <= total_im;
  end

  // angle, loop filter, lock and NCO
  logic angle_valid;
  logic signed [ANGLE_W-1:0] angle;
  logic [LAG_DELAY-1:0] lag_pipe;

  // the lag of a word, from the clock ahead of its difference to the clock of its angle
  always_ff @(posedge clk) begin
    if (!rst_n) lag_pipe <= '0;
    else lag_pipe <= {lag_pipe[LAG_DELAY-2:0], locked};
  end

  mh_fo_angle u_angle (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valid),
      .in_re    (sum_re),
      .in_im    (sum_im),
      .out_valid(angle_valid),
      .out_angle(angle)
  );

  mh_fo_loop u_loop (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (angle_valid),
      .in_angle  (angle),
      .in_lag    (lag_pipe[LAG_DELAY-1]),
      .acq_kp    (acq_kp),
      .acq_ki    (acq_ki),
      .trk_kp    (trk_kp),
      .trk_ki    (trk_ki),
      .lock_band (lock_band),
      .lock_count(lock_count),
      .locked    (locked),
      .freq      (freq),
      .phase     (nco_phase)
  );

endmodule
