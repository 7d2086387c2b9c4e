module mh_wavg_weights
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX,
    localparam int JOB_CLOCKS = 33
) (
    input logic clk,
    input logic rst_n,

    input logic [JOB_CLOCKS:1] since_boundary,

    input logic [NUM_SC-1:0][VAR_W-1:0] variance,
    input logic [NUM_SC-1:0]            has_blocks,
    input logic [NUM_SC-1:0]            active,
    input logic [ REF_W-1:0]            reference,

    output logic [NUM_SC-1:0][WEIGHT_USE_W-1:0] weight,
    output logic                                weights_zero,
    output logic [NUM_SC-1:0][       SNR_W-1:0] snr
);

  localparam int SLOT_W = $clog2(WEIGHT_SLOTS);
  localparam int SHIFT_W = 4;
  localparam int ALIGN_W = RECIP_IN_W;
  localparam int SCALED_W = RECIP_MANT_W + RECIP_W;
  localparam int STEP_W = WEIGHT_W + 1;
  localparam int SUM_W = WEIGHT_W + 1;
  localparam int RAMP_COUNT_W = RAMP_FRAC;

  // slots of one boundary, counted in clocks after it
  localparam int VAR_IN = 3;
  localparam int RAW_OUT = VAR_IN + RECIP_LAT;
  localparam int RAW_SUM = RAW_OUT + 1;
  localparam int SUM_IN = RAW_SUM + WEIGHT_SLOTS;
  localparam int ALIGN = SUM_IN + RECIP_LAT;
  localparam int SCALE = ALIGN + 1;
  localparam int WEIGHT_SUM = SCALE + 1;
  localparam int RESIDUE = WEIGHT_SUM + WEIGHT_SLOTS;
  localparam int RAMP = RESIDUE + 1;

  typedef logic [WEIGHT_W-1:0] target_t;

  function automatic logic [SLOT_W-1:0] slot_of(logic [WEIGHT_SLOTS-1:0] window);
    for (int slot = 0; slot < WEIGHT_SLOTS; slot++) begin
      if (window[slot]) return SLOT_W'(slot);
    end
    return '0;
  endfunction

  logic [WEIGHT_SLOTS-1:0][VAR_W-1:0] slot_variance;
  logic [WEIGHT_SLOTS-1:0] slot_active;
  logic [WEIGHT_SLOTS-1:0] slot_blocks;

  always_comb begin
    slot_variance = '0;
    slot_active   = '0;
    slot_blocks   = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      slot_variance[sc] = variance[sc];
      slot_active[sc]   = active[sc];
      slot_blocks[sc]   = has_blocks[sc];
    end
  end

  // shared reciprocal, the variances first and then their sum
  logic [RECIP_IN_W-1:0] recip_in;
  logic [RECIP_W-1:0] recip;
  logic [RECIP_ZEROS_W-1:0] zeros;
  logic [RECIP_IN_W-1:0] raw_sum;

  logic var_busy;
  logic [SLOT_W-1:0] var_slot;

  assign var_busy = |since_boundary[VAR_IN+:WEIGHT_SLOTS];
  assign var_slot = slot_of(since_boundary[VAR_IN+:WEIGHT_SLOTS]);

  always_comb begin
    if (var_busy) begin
      recip_in = RECIP_IN_W'(slot_variance[var_slot]);
    end else if (since_boundary[SUM_IN]) begin
      recip_in = raw_sum;
    end else begin
      recip_in = '0;
    end
  end

  mh_wavg_recip u_recip (
      .clk  (clk),
      .value(recip_in),
      .recip(recip),
      .zeros(zeros)
  );

  // raw weights and SNR
  logic [WEIGHT_SLOTS-1:0][RAW_WEIGHT_W-1:0] raw_weight;
  logic [RAW_WEIGHT_W-1:0] raw_now;
  logic [SHIFT_W-1:0] raw_shift;

  assign raw_shift = SHIFT_W'(zeros - RECIP_ZEROS_W'(RECIP_IN_W - RECIP_MANT_W));
  assign raw_now   = RAW_WEIGHT_W'(recip) << raw_shift;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WEIGHT_SLOTS; slot++) begin
      if (since_boundary[RAW_OUT+slot]) raw_weight[slot] <= slot_active[slot] ? raw_now : '0;
    end
  end

  logic [RAW_WEIGHT_W-SNR_SHIFT-1:0] snr_now;

  assign snr_now = raw_now[RAW_WEIGHT_W-1:SNR_SHIFT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snr <= '0;
    end else begin
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (since_boundary[RAW_OUT+sc]) begin
          if (!slot_blocks[sc]) begin
            snr[sc] <= '0;
          end else if (snr_now > (RAW_WEIGHT_W - SNR_SHIFT)'((1 << SNR_W) - 1)) begin
            snr[sc] <= '1;
          end else begin
            snr[sc] <= snr_now[SNR_W-1:0];
          end
        end
      end
    end
  end

  // sum of the raw weights
  logic sum_busy;
  logic [SLOT_W-1:0] sum_slot;

  assign sum_busy = |since_boundary[RAW_SUM+:WEIGHT_SLOTS];
  assign sum_slot = slot_of(since_boundary[RAW_SUM+:WEIGHT_SLOTS]);

  always_ff @(posedge clk) begin
    if (sum_busy) begin
      raw_sum <= (sum_slot == '0 ? '0 : raw_sum) + RECIP_IN_W'(raw_weight[sum_slot]);
    end
  end

  // the residue goes to the reference, or to the lowest active subcarrier when the reference has none
  logic [SLOT_W-1:0] residue_slot;
  logic any_active;

  always_ff @(posedge clk) begin
    if (since_boundary[SUM_IN]) begin
      any_active   <= |slot_active;
      residue_slot <= slot_active[reference] ? SLOT_W'(reference) : slot_of(slot_active);
    end
  end

  // normalize by the reciprocal of the sum
  logic [RECIP_W-1:0] sum_recip;
  logic [RECIP_ZEROS_W-1:0] sum_zeros;
  logic [RECIP_ZEROS_W-1:0] align_zeros;
  logic [RECIP_MANT_W-1:0] mantissa;
  logic align_busy;
  logic [SLOT_W-1:0] align_slot;

  assign align_busy  = |since_boundary[ALIGN+:WEIGHT_SLOTS];
  assign align_slot  = slot_of(since_boundary[ALIGN+:WEIGHT_SLOTS]);

  // the sum's reciprocal is still at the unit's output in the first alignment clock
  assign align_zeros = since_boundary[ALIGN] ? zeros : sum_zeros;

  always_ff @(posedge clk) begin
    if (since_boundary[ALIGN]) begin
      sum_recip <= recip;
      sum_zeros <= zeros;
    end
    if (align_busy) begin
      mantissa <= RECIP_MANT_W'((ALIGN_W'(raw_weight[align_slot]) << align_zeros)
          >> (ALIGN_W - RECIP_MANT_W));
    end
  end

  target_t [WEIGHT_SLOTS-1:0] target;
  logic [SCALED_W-1:0] scaled;
  logic [SUM_W-1:0] target_sum;
  logic target_busy;
  logic [SLOT_W-1:0] target_slot;

  assign scaled = mantissa * sum_recip;
  assign target_busy = |since_boundary[WEIGHT_SUM+:WEIGHT_SLOTS];
  assign target_slot = slot_of(since_boundary[WEIGHT_SUM+:WEIGHT_SLOTS]);

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < WEIGHT_SLOTS; slot++) begin
      if (since_boundary[SCALE+slot]) begin
        target[slot] <= WEIGHT_W'(scaled >> WEIGHT_FRAC);
      end
      if (since_boundary[RESIDUE] && any_active && residue_slot == SLOT_W'(slot)) begin
        target[slot] <= target[slot] + WEIGHT_W'(SUM_W'(1 << WEIGHT_FRAC) - target_sum);
      end
    end
    if (target_busy) begin
      target_sum <= (target_slot == '0 ? '0 : target_sum) + SUM_W'(target[target_slot]);
    end
  end

  // ramp in 16 steps of the difference, so the sum stays exact at every clock
  logic signed [STEP_W-1:0] step[NUM_SC];
  logic [RAMP_COUNT_W-1:0] ramp_left;
  logic [NUM_SC-1:0][WEIGHT_USE_W-1:0] weight_next;
  logic jump;

  assign jump = weights_zero || !any_active;

  always_comb begin
    weight_next = weight;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (since_boundary[RAMP] && jump) begin
        weight_next[sc] = {target[sc], RAMP_FRAC'(0)};
      end else if (since_boundary[RAMP]) begin
        weight_next[sc] = weight[sc] + WEIGHT_USE_W
            '($signed({1'b0, target[sc]}) - $signed({1'b0, weight[sc][WEIGHT_USE_W-1:RAMP_FRAC]}));
      end else if (ramp_left != '0) begin
        weight_next[sc] = weight[sc] + WEIGHT_USE_W'(step[sc]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (since_boundary[RAMP]) begin
        step[sc] <= $signed({1'b0, target[sc]}) -
            $signed({1'b0, weight[sc][WEIGHT_USE_W-1:RAMP_FRAC]});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight <= '0;
      weights_zero <= 1'b1;
      ramp_left <= '0;
    end else begin
      weight <= weight_next;
      weights_zero <= weight_next == '0;
      if (since_boundary[RAMP]) begin
        ramp_left <= jump ? '0 : RAMP_COUNT_W'(RAMP_STEPS - 1);
      end else if (ramp_left != '0) begin
        ramp_left <= ramp_left - 1'b1;
      end
    end
  end

endmodule
