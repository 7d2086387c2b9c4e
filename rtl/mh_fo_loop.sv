module mh_fo_loop
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      in_valid,
    input logic signed [ANGLE_W-1:0] in_angle,
    input logic                      in_lag,

    input logic [GAIN_W-1:0] acq_kp,
    input logic [GAIN_W-1:0] acq_ki,
    input logic [GAIN_W-1:0] trk_kp,
    input logic [GAIN_W-1:0] trk_ki,
    input logic [LOCK_BAND_W-1:0] lock_band,
    input logic [LOCK_COUNT_W-1:0] lock_count,

    output logic                     locked,
    output logic signed [FREQ_W-1:0] freq,
    output lane_phase_t              phase
);

  localparam int R_STEP_W = ANGLE_W + 10;
  localparam int F_STEP_W = ANGLE_W + 14;
  localparam int R_SUM_W = (R_STEP_W > LOOP_R_W ? R_STEP_W : LOOP_R_W) + 1;
  localparam int F_SUM_W = LOOP_F_W + 3;
  localparam int FREQ_SHIFT = LOOP_F_W - FREQ_W;
  localparam int M_W = ANGLE_W + LOCK_SMOOTH_SHIFT + 1;
  localparam int MARGIN_W = M_W + 2;
  localparam logic signed [R_SUM_W-1:0] R_MAX = R_SUM_W'((64'sd1 <<< (LOOP_R_W - 1)) - 1);
  localparam logic signed [R_SUM_W-1:0] R_MIN = -R_SUM_W'(64'sd1 <<< (LOOP_R_W - 1));
  localparam logic signed [F_SUM_W-1:0] F_MAX = F_SUM_W'((64'sd1 <<< (LOOP_F_W - 1)) - 1);
  localparam logic signed [F_SUM_W-1:0] F_MIN = -F_SUM_W'(64'sd1 <<< (LOOP_F_W - 1));
  localparam logic [NCO_W-1:0] PHASE_ROUND = NCO_W'(1) << (NCO_W - PHASE_W - 1);

  logic signed [ANGLE_W-1:0] angle;
  logic contribute;
  logic signed [R_STEP_W-1:0] r_step_acq;
  logic signed [R_STEP_W-1:0] r_step_trk;
  logic signed [F_STEP_W-1:0] f_step_acq;
  logic signed [F_STEP_W-1:0] f_step_trk;
  logic signed [F_STEP_W-1:0] f_step_gear;
  logic gear_below;
  logic gear_next_below;
  logic [GAIN_W-1:0] word_acq_kp;

  logic signed [LOOP_R_W-1:0] drift;
  logic signed [LOOP_F_W-1:0] frequency;
  logic signed [M_W-1:0] smoothed;
  logic [LOCK_COUNT_W-1:0] in_count;
  logic [LOCK_COUNT_W-1:0] out_count;
  logic [NCO_W-1:0] accumulator;
  logic [GAIN_W-1:0] gear;
  logic [GEAR_COUNT_W-1:0] gear_count;
  logic gear_stepped;

  // gain shifts for both lock states ahead of the update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contribute <= 1'b0;
    end else begin
      contribute <= in_valid;
    end
  end

  // an angle over four symbols is a quarter of the residual per symbol
  logic signed [ANGLE_W-1:0] residual;

  assign residual = in_lag ? in_angle >>> 2 : in_angle;

  // The previous word's update runs in this clock. Unlocked, it reloads the gear with that word's
  // ACQ_KP, which a commit on the word can change, so the shift takes that value here. Locked, it
  // can still step the gear by one, so the update clock takes the step or its half, and the
  // comparisons for both cases are made here against the configuration of this word.
  logic [GAIN_W-1:0] gear_ahead;

  assign gear_ahead = locked ? gear : word_acq_kp;

  always_ff @(posedge clk) begin
    angle <= residual;
    r_step_acq <= (R_STEP_W'(residual) <<< 10) >>> acq_ki;
    r_step_trk <= (R_STEP_W'(residual) <<< 10) >>> trk_ki;
    f_step_acq <= (F_STEP_W'(residual) <<< 14) >>> acq_kp;
    f_step_trk <= (F_STEP_W'(residual) <<< 14) >>> trk_kp;
    f_step_gear <= (F_STEP_W'(residual) <<< 14) >>> gear_ahead;
    gear_below <= gear_ahead < trk_kp;
    gear_next_below <= {1'b0, gear_ahead} + 1'b1 < {1'b0, trk_kp};
    word_acq_kp <= acq_kp;
  end

  // loop filter
  logic signed [R_STEP_W-1:0] r_step;
  logic signed [F_STEP_W-1:0] f_step;
  logic signed [ R_SUM_W-1:0] drift_sum;
  logic signed [ F_SUM_W-1:0] freq_sum;
  logic signed [ F_SUM_W-1:0] freq_sum_high;
  logic signed [ F_SUM_W-1:0] freq_sum_low;
  logic signed [ F_SUM_W-1:0] freq_next;
  logic signed [LOOP_R_W-1:0] drift_next;

  function automatic logic signed [LOOP_F_W-1:0] sat_freq(input logic signed [F_SUM_W-1:0] value);
    if (value > F_MAX) return F_MAX[LOOP_F_W-1:0];
    if (value < F_MIN) return F_MIN[LOOP_F_W-1:0];
    return value[LOOP_F_W-1:0];
  endfunction

  // proportional step of the gear in use
  logic below_trk;
  logic signed [F_STEP_W-1:0] f_step_geared;

  assign below_trk = gear_stepped ? gear_next_below : gear_below;
  assign f_step_geared = gear_stepped ? f_step_gear >>> 1 : f_step_gear;

  // The frequency sum takes drift_sum >>> 8 as the two shifted operands plus the carry out of their
  // low bytes, so it does not wait for the drift adder. Drift saturation then picks a sum built on
  // the clamped drift.
  always_comb begin
    logic carry;
    r_step = locked ? r_step_trk : r_step_acq;
    if (!locked) f_step = f_step_acq;
    else if (below_trk) f_step = f_step_geared;
    else f_step = f_step_trk;
    drift_sum = R_SUM_W'(drift) + R_SUM_W'(r_step);
    carry = (9'(drift[7:0]) + 9'(r_step[7:0])) >= 9'd256;
    freq_sum = F_SUM_W'(frequency) + F_SUM_W'(f_step) + F_SUM_W'(drift >>> 8) +
        F_SUM_W'(r_step >>> 8) + F_SUM_W'(carry);
    freq_sum_high = F_SUM_W'(frequency) + F_SUM_W'(f_step) + F_SUM_W'(R_MAX >>> 8);
    freq_sum_low = F_SUM_W'(frequency) + F_SUM_W'(f_step) + F_SUM_W'(R_MIN >>> 8);
    if (drift_sum > R_MAX) begin
      drift_next = R_MAX[LOOP_R_W-1:0];
      freq_next  = freq_sum_high;
    end else if (drift_sum < R_MIN) begin
      drift_next = R_MIN[LOOP_R_W-1:0];
      freq_next  = freq_sum_low;
    end else begin
      drift_next = drift_sum[LOOP_R_W-1:0];
      freq_next  = freq_sum;
    end
  end

  // lock detector
  logic [LOCK_COUNT_W-1:0] count_limit;
  logic signed [M_W-1:0] smoothed_next;
  logic in_band;
  logic in_reach;
  logic out_reach;

  // M + (((e << 6) - M) >>> 6) is computed as M + e + ((-M) >>> 6), which has no shifted sum.
  // The band test adds the band to the same operands, so it runs beside the update.
  always_comb begin
    logic signed [MARGIN_W-1:0] below;
    logic signed [MARGIN_W-1:0] above;
    logic signed [MARGIN_W-1:0] band;
    logic signed [MARGIN_W-1:0] decay;
    count_limit = (lock_count == '0) ? LOCK_COUNT_W'(1) : lock_count;
    band = MARGIN_W'({lock_band, LOCK_SMOOTH_SHIFT'(0)});
    decay = MARGIN_W'(-MARGIN_W'(smoothed)) >>> LOCK_SMOOTH_SHIFT;
    smoothed_next = M_W'(MARGIN_W'(smoothed) + MARGIN_W'(angle) + decay);
    below = MARGIN_W'(smoothed) + MARGIN_W'(angle) + decay + band;
    above = band - MARGIN_W'(smoothed) - MARGIN_W'(angle) - decay;
    in_band = contribute && !below[MARGIN_W-1] && !above[MARGIN_W-1];
    in_reach = in_count >= count_limit - LOCK_COUNT_W'(1);
    out_reach = out_count >= count_limit - LOCK_COUNT_W'(1);
  end

  // gear shift after lock, one step per 2^gear included words
  logic gear_full;

  assign gear_full = GEAR_COUNT_W'(gear_count + 1'b1) == GEAR_COUNT_W'(1) << gear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gear <= '0;
      gear_count <= '0;
      gear_stepped <= 1'b0;
    end else begin
      gear_stepped <= 1'b0;
      if (!locked) begin
        gear <= word_acq_kp;
        gear_count <= '0;
      end else if (contribute && below_trk) begin
        gear_count <= gear_full ? '0 : gear_count + 1'b1;
        if (gear_full) begin
          gear <= gear + 1'b1;
          gear_stepped <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drift <= '0;
      frequency <= '0;
      smoothed <= '0;
      in_count <= '0;
      out_count <= '0;
      locked <= 1'b0;
    end else begin
      if (contribute) begin
        drift <= drift_next;
        frequency <= sat_freq(freq_next);
        smoothed <= smoothed_next;
      end
      if (in_band) begin
        in_count  <= in_reach ? count_limit : in_count + LOCK_COUNT_W'(1);
        out_count <= '0;
        if (in_reach) locked <= 1'b1;
        if (in_reach && !locked) drift <= '0;
      end else begin
        out_count <= out_reach ? count_limit : out_count + LOCK_COUNT_W'(1);
        // A word without terms keeps the in-band count, because with few subcarriers and valid gaps
        // such words come often enough to keep the loop from ever locking.
        if (contribute || out_reach) in_count <= '0;
        if (out_reach) locked <= 1'b0;
      end
    end
  end

  assign freq = FREQ_W'(frequency >>> FREQ_SHIFT);

  // The accumulator holds A + 2^11, so the lane phases drop the low bits without a rounding adder.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulator <= PHASE_ROUND;
      phase <= '0;
    end else begin
      accumulator <= accumulator + (NCO_W'(freq) << 2);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        phase[lane] <= PHASE_W'((accumulator + NCO_W'(lane) * NCO_W'(freq)) >> (NCO_W - PHASE_W));
      end
    end
  end

endmodule
