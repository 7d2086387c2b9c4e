module mh_slice_sc
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     marker,
    input logic                     enable,
    input logic [      SCALE_W-1:0] soft_scale,
    input logic [PILOT_COUNT_W-1:0] sync_count,
    input logic [PILOT_COUNT_W-1:0] loss_count,

    input logic      [NUM_LANES-1:0]            data_valid,
    input logic      [NUM_LANES-1:0]            data_pilot,
    input logic      [NUM_LANES-1:0][TAG_W-1:0] data_tag,
    input sym_pair_t                            data,

    input logic        [NUM_LANES-1:0]            phase_valid,
    input lane_phase_t                            phase,
    input logic        [NUM_LANES-1:0][TAG_W-1:0] phase_tag,
    input logic                                   phase_restart,
    input logic                                   phase_qualified,

    output logic [NUM_LANES-1:0] out_valid,
    output logic [NUM_LANES-1:0] out_pilot,
    output logic [NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_i,
    output logic [NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] out_q,
    output logic [NUM_POL-1:0][NUM_LANES-1:0][HARD_W-1:0] out_hard,

    output logic [NUM_POL-1:0] pilot_sync,
    output logic               slip
);

  localparam int PRODUCT_W = SYM_W + PHASOR_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int SCALED_W = ROT_W + SCALE_W + 1;
  localparam int ROUNDED_W = SCALED_W - SOFT_SHIFT;

  // the slice stage that checks pilots and applies a committed configuration
  localparam int CHECK_STAGE = 3;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  typedef struct packed {
    logic signed [ROT_W-1:0] re;
    logic signed [ROT_W-1:0] im;
  } rot_t;

  typedef struct packed {
    logic [NUM_LANES-1:0] valid;
    logic [NUM_LANES-1:0] pilot;
  } flags_t;

  typedef struct packed {
    logic [NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] soft_i;
    logic [NUM_POL-1:0][NUM_LANES-1:0][SOFT_W-1:0] soft_q;
    logic [NUM_POL-1:0][NUM_LANES-1:0][HARD_W-1:0] hard;
  } result_t;

  function automatic rot_t quarter_turn(rot_t value, logic [QUADRANT_W-1:0] count);
    unique case (count)
      2'd0: return value;
      2'd1: return '{re: value.im, im: -value.re};
      2'd2: return '{re: -value.re, im: -value.im};
      default: return '{re: -value.im, im: value.re};
    endcase
  endfunction

  function automatic logic signed [SOFT_W-1:0] soft_clamp(scaled_t scaled);
    logic signed [ROUNDED_W-1:0] rounded;
    rounded = ROUNDED_W'((scaled + SCALED_W'(1 << (SOFT_SHIFT - 1))) >>> SOFT_SHIFT);
    if (rounded > ROUNDED_W'(SOFT_MAX)) return SOFT_W'(SOFT_MAX);
    if (rounded < -ROUNDED_W'(SOFT_MAX)) return -SOFT_W'(SOFT_MAX);
    return rounded[SOFT_W-1:0];
  endfunction

  // control pipeline up to the check stage
  logic [CHECK_STAGE-1:0][NUM_LANES-1:0] valid_pipe;
  logic [CHECK_STAGE-1:0][NUM_LANES-1:0] pilot_pipe;
  logic [CHECK_STAGE-1:0] marker_pipe;
  logic [CHECK_STAGE-1:0] restart_pipe;
  logic [CHECK_STAGE-1:0] qualified_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe     <= '0;
      pilot_pipe     <= '0;
      marker_pipe    <= '0;
      restart_pipe   <= '0;
      qualified_pipe <= '0;
    end else begin
      valid_pipe     <= {valid_pipe[CHECK_STAGE-2:0], data_valid};
      pilot_pipe     <= {pilot_pipe[CHECK_STAGE-2:0], data_pilot};
      marker_pipe    <= {marker_pipe[CHECK_STAGE-2:0], marker};
      restart_pipe   <= {restart_pipe[CHECK_STAGE-2:0], phase_restart};
      qualified_pipe <= {qualified_pipe[CHECK_STAGE-2:0], phase_qualified};
    end
  end

  // phasor lookup, with the data and both tags held beside it
  phasor_t [NUM_LANES-1:0] phasor;
  sym_pair_t lookup_data;

  /* verilator lint_off UNUSEDSIGNAL */
  // the lookup tags and phase valid are read only by the bound checker at the multiply
  logic [NUM_LANES-1:0][TAG_W-1:0] lookup_data_tag;
  logic [NUM_LANES-1:0][TAG_W-1:0] lookup_phase_tag;
  logic [NUM_LANES-1:0] lookup_phase_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lookup
    mh_phasor u_phasor (
        .clk   (clk),
        .phase (phase[lane]),
        .phasor(phasor[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_data_tag <= '0;
      lookup_phase_tag <= '0;
      lookup_phase_valid <= '0;
    end else begin
      lookup_data_tag <= data_tag;
      lookup_phase_tag <= phase_tag;
      lookup_phase_valid <= phase_valid;
    end
  end

  always_ff @(posedge clk) lookup_data <= data;

  // products
  product_t [NUM_POL-1:0][NUM_LANES-1:0] re_cos;
  product_t [NUM_POL-1:0][NUM_LANES-1:0] im_sin;
  product_t [NUM_POL-1:0][NUM_LANES-1:0] im_cos;
  product_t [NUM_POL-1:0][NUM_LANES-1:0] re_sin;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        re_cos[pol][lane] <= lookup_data[pol][lane].re * phasor[lane].re;
        im_sin[pol][lane] <= lookup_data[pol][lane].im * phasor[lane].im;
        im_cos[pol][lane] <= lookup_data[pol][lane].im * phasor[lane].re;
        re_sin[pol][lane] <= lookup_data[pol][lane].re * phasor[lane].im;
      end
    end
  end

  // sums and rounding, the rotated symbol always fits without saturation
  rot_t [NUM_POL-1:0][NUM_LANES-1:0] derotated;

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic signed [SUM_W-1:0] sum_re;
        logic signed [SUM_W-1:0] sum_im;
        sum_re = SUM_W'(re_cos[pol][lane]) + SUM_W'(im_sin[pol][lane]) + SUM_W'(1 << (PHASOR_FRAC - 1));
        sum_im = SUM_W'(im_cos[pol][lane]) - SUM_W'(re_sin[pol][lane]) + SUM_W'(1 << (PHASOR_FRAC - 1));
        derotated[pol][lane].re <= ROT_W'(sum_re >>> PHASOR_FRAC);
        derotated[pol][lane].im <= ROT_W'(sum_im >>> PHASOR_FRAC);
      end
    end
  end

  // committed configuration of the word in the check stage
  logic enable_active;
  logic [SCALE_W-1:0] scale_active;
  logic [PILOT_COUNT_W-1:0] sync_count_active;
  logic [PILOT_COUNT_W-1:0] loss_count_active;
  logic enable_now;
  logic [SCALE_W-1:0] scale_now;
  logic [PILOT_COUNT_W-1:0] sync_count_now;
  logic [PILOT_COUNT_W-1:0] loss_count_now;

  assign enable_now = marker_pipe[CHECK_STAGE-1] ? enable : enable_active;
  assign scale_now = marker_pipe[CHECK_STAGE-1] ? soft_scale : scale_active;
  assign sync_count_now = marker_pipe[CHECK_STAGE-1] ? sync_count : sync_count_active;
  assign loss_count_now = marker_pipe[CHECK_STAGE-1] ? loss_count : loss_count_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_active <= 1'b0;
      scale_active <= '0;
      sync_count_active <= '0;
      loss_count_active <= '0;
    end else begin
      enable_active <= enable_now;
      scale_active <= scale_now;
      sync_count_active <= sync_count_now;
      loss_count_active <= loss_count_now;
    end
  end

  // pilot lane, the lowest lane with a strobe, checked when it is valid and skipped otherwise
  logic [NUM_LANES-1:0] check_valid;
  logic [NUM_LANES-1:0] strobe_lanes;
  logic [NUM_LANES-1:0] from_pilot;
  logic [  NUM_POL-1:0] pilot_sign_i;
  logic [  NUM_POL-1:0] pilot_sign_q;
  logic                 checked;
  logic                 skipped;

  assign check_valid  = valid_pipe[CHECK_STAGE-1] & {NUM_LANES{enable_now}};
  assign strobe_lanes = pilot_pipe[CHECK_STAGE-1];

  always_comb begin
    from_pilot   = '0;
    checked      = 1'b0;
    pilot_sign_i = '0;
    pilot_sign_q = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (strobe_lanes[lane]) begin
        checked = check_valid[lane];
        for (int pol = 0; pol < NUM_POL; pol++) begin
          pilot_sign_i[pol] = derotated[pol][lane].re[ROT_W-1];
          pilot_sign_q[pol] = derotated[pol][lane].im[ROT_W-1];
        end
      end
    end
    from_pilot[0] = strobe_lanes[0];
    for (int lane = 1; lane < NUM_LANES; lane++) begin
      from_pilot[lane] = from_pilot[lane-1] | strobe_lanes[lane];
    end
  end

  assign skipped = |strobe_lanes && !checked;

  // acquisition and slip tracking per polarization
  logic [NUM_POL-1:0][QUADRANT_W-1:0] correction;
  logic [NUM_POL-1:0][QUADRANT_W-1:0] next_correction;
  /* verilator lint_off UNUSEDSIGNAL */
  // the declared sync, ahead of its confirmation, is read only by the bound checker
  logic [NUM_POL-1:0] declared;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_POL-1:0] pol_slip;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
    mh_slice_pilot u_pilot (
        .clk            (clk),
        .rst_n          (rst_n),
        .check          (checked),
        .skip           (skipped),
        .restart        (restart_pipe[CHECK_STAGE-1]),
        .qualified      (qualified_pipe[CHECK_STAGE-1]),
        .sign_i         (pilot_sign_i[pol]),
        .sign_q         (pilot_sign_q[pol]),
        .sync_count     (sync_count_now),
        .loss_count     (loss_count_now),
        .correction     (correction[pol]),
        .next_correction(next_correction[pol]),
        .in_sync        (declared[pol]),
        .reported       (pilot_sync[pol]),
        .slip           (pol_slip[pol])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) slip <= 1'b0;
    else slip <= |pol_slip;
  end

  // quadrant correction, the new value from the pilot lane on
  flags_t corrected_flags;
  rot_t [NUM_POL-1:0][NUM_LANES-1:0] corrected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_flags <= '0;
    end else begin
      corrected_flags.valid <= check_valid;
      corrected_flags.pilot <= pilot_pipe[CHECK_STAGE-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        corrected[pol][lane] <= quarter_turn(
            derotated[pol][lane], from_pilot[lane] ? next_correction[pol] : correction[pol]);
      end
    end
  end

  // decisions and soft scaling
  flags_t decided_flags;
  logic [NUM_POL-1:0][NUM_LANES-1:0][HARD_W-1:0] decided_hard;
  scaled_t [NUM_POL-1:0][NUM_LANES-1:0] scaled_i;
  scaled_t [NUM_POL-1:0][NUM_LANES-1:0] scaled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) decided_flags <= '0;
    else decided_flags <= corrected_flags;
  end

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        decided_hard[pol][lane] <= {
          qam_gray(qam_level(corrected[pol][lane].re)), qam_gray(qam_level(corrected[pol][lane].im))
        };
        scaled_i[pol][lane] <= corrected[pol][lane].re * $signed({1'b0, scale_active});
        scaled_q[pol][lane] <= corrected[pol][lane].im * $signed({1'b0, scale_active});
      end
    end
  end

  // soft rounding and clamp
  flags_t  result_flags;
  result_t result;

  always_ff @(posedge clk) begin
    if (!rst_n) result_flags <= '0;
    else result_flags <= decided_flags;
  end

  always_ff @(posedge clk) begin
    result.hard <= decided_hard;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        result.soft_i[pol][lane] <= soft_clamp(scaled_i[pol][lane]);
        result.soft_q[pol][lane] <= soft_clamp(scaled_q[pol][lane]);
      end
    end
  end

  // output balance
  flags_t  [LAT_BALANCE-1:0] balance_flags;
  result_t [LAT_BALANCE-1:0] balance;

  always_ff @(posedge clk) begin
    if (!rst_n) balance_flags <= '0;
    else balance_flags <= {balance_flags[LAT_BALANCE-2:0], result_flags};
  end

  always_ff @(posedge clk) balance <= {balance[LAT_BALANCE-2:0], result};

  assign out_valid = balance_flags[LAT_BALANCE-1].valid;
  assign out_pilot = balance_flags[LAT_BALANCE-1].pilot;
  assign out_i = balance[LAT_BALANCE-1].soft_i;
  assign out_q = balance[LAT_BALANCE-1].soft_q;
  assign out_hard = balance[LAT_BALANCE-1].hard;

endmodule
