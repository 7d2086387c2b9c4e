module mh_tb_cover
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_SC-1:0][1:0] health_state,
    input logic [NUM_SC-1:0] failed,
    input logic [NUM_SC-1:0][PHASE_W-1:0] offset,
    input logic [REF_W-1:0] reference,
    input logic [2:0] preferred,
    input logic [PHASE_W-1:0] common_phase,
    input logic weights_zero,

    input logic [NUM_SC-1:0][SKEW_W-1:0] skew,
    input logic [NUM_SC-1:0] restart,

    input logic [NUM_SC-1:0][NUM_POL-1:0] slip,
    input logic [NUM_SC-1:0][NUM_POL-1:0][1:0] residual,

    input logic [NUM_SC-1:0][MODE_W-1:0] adapt_mode,
    input logic [NUM_SC-1:0] switch_to_dd,
    input logic [NUM_SC-1:0] fall_back,
    input logic [NUM_SC-1:0] reseed
);

  // health state encoding of mh_wavg_sc
  localparam logic [1:0] TRACKING = 2'd0;
  localparam logic [1:0] RESTORING = 2'd1;
  localparam logic [1:0] FAILED = 2'd2;

  typedef enum int {
    SC_DIES,
    QUADRANT_DISAGREE,
    WRAP_UP,
    WRAP_DOWN,
    SLIP_ONE,
    MAX_SKEW
  } corner_e;

  typedef enum int {
    SWITCH_TO_DD,
    FALL_BACK,
    RESEED
  } adapt_event_e;

  covergroup cg_corner with function sample (corner_e corner);
    cp_corner: coverpoint corner {
      bins sc_dies = {SC_DIES};
      bins quadrant_disagree = {QUADRANT_DISAGREE};
      bins wrap_up = {WRAP_UP};
      bins wrap_down = {WRAP_DOWN};
      bins slip_one = {SLIP_ONE};
      bins max_skew = {MAX_SKEW};
    }
  endgroup

  covergroup cg_health with function sample (int sc, logic [1:0] from_state, logic [1:0] to_state);
    cp_sc: coverpoint sc {bins sc[] = {[0 : NUM_SC - 1]};}
    cp_state: coverpoint to_state {
      bins tracking = {TRACKING}; bins restoring = {RESTORING}; bins failed = {FAILED};
    }
    cp_transition: coverpoint {
      from_state, to_state
    } {
      bins restoring_tracking = {{RESTORING, TRACKING}};
      bins tracking_restoring = {{TRACKING, RESTORING}};
      bins tracking_failed = {{TRACKING, FAILED}};
      bins restoring_failed = {{RESTORING, FAILED}};
      bins failed_restoring = {{FAILED, RESTORING}};
    }
    x_sc_state: cross cp_sc, cp_state;
    x_sc_transition: cross cp_sc, cp_transition;
  endgroup

  covergroup cg_handover with function sample (logic to_preferred, logic from_preferred);
    cp_to_preferred: coverpoint to_preferred {bins away = {0}; bins back = {1};}
    cp_from_preferred: coverpoint from_preferred {bins other = {0}; bins preferred = {1};}
  endgroup

  covergroup cg_adapt_mode with function sample (logic [MODE_W-1:0] mode);
    cp_mode: coverpoint mode {
      bins frozen = {MODE_FROZEN};
      bins cma = {MODE_CMA};
      bins dd = {MODE_DD};
      bins auto_switching = {MODE_AUTO};
    }
  endgroup

  covergroup cg_adapt_event with function sample (adapt_event_e kind);
    cp_event: coverpoint kind {
      bins switch_to_dd = {SWITCH_TO_DD}; bins fall_back = {FALL_BACK}; bins reseed = {RESEED};
    }
  endgroup

  covergroup cg_slip with function sample (int pol, logic [1:0] step);
    cp_pol: coverpoint pol {bins pol[] = {[0 : NUM_POL - 1]};}
    cp_step: coverpoint step {
      bins quarter_up = {2'd1}; bins half = {2'd2}; bins quarter_down = {2'd3};
    }
    x_pol_step: cross cp_pol, cp_step;
  endgroup

  covergroup cg_skew_restart with function sample (logic increase);
    cp_direction: coverpoint increase {bins down = {0}; bins up = {1};}
  endgroup

  cg_corner corner_cover = new;
  cg_health health_cover = new;
  cg_handover handover_cover = new;
  cg_adapt_mode adapt_mode_cover = new;
  cg_adapt_event adapt_event_cover = new;
  cg_slip slip_cover = new;
  cg_skew_restart skew_restart_cover = new;

  // previous values
  logic running;
  logic [NUM_SC-1:0][1:0] health_last;
  logic [NUM_SC-1:0] failed_last;
  logic [REF_W-1:0] reference_last;
  logic [1:0] wrap_last;
  logic disagree_last;
  logic max_skew_last;
  logic [NUM_SC-1:0][SKEW_W-1:0] skew_last;
  logic [NUM_SC-1:0] skew_increase;
  logic [NUM_SC-1:0][MODE_W-1:0] mode_last;

  // quadrant of each offset against the reference
  logic disagree;
  logic max_skew;

  always_comb begin
    logic [1:0] reference_quadrant;
    reference_quadrant =
        2'((offset[reference] + PHASE_W'(QUARTER_TURN / 2)) >> $clog2(QUARTER_TURN));
    disagree = NUM_SC > 1;
    max_skew = 1'b1;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      logic [1:0] quadrant;
      quadrant = 2'((offset[sc] + PHASE_W'(QUARTER_TURN / 2)) >> $clog2(QUARTER_TURN));
      if (REF_W'(sc) != reference && quadrant == reference_quadrant) disagree = 1'b0;
      if (skew[sc] != '1) max_skew = 1'b0;
    end
  end

  always @(posedge clk) begin
    running <= rst_n;
    health_last <= health_state;
    failed_last <= failed;
    reference_last <= reference;
    wrap_last <= common_phase[PHASE_W-1-:2];
    disagree_last <= disagree;
    max_skew_last <= max_skew;
    skew_last <= skew;
    mode_last <= adapt_mode;

    if (rst_n && running) begin
      for (int sc = 0; sc < NUM_SC; sc++) begin
        if (health_state[sc] != health_last[sc])
          health_cover.sample(sc, health_last[sc], health_state[sc]);
        if (failed[sc] && !failed_last[sc] && (~failed & ~(NUM_SC'(1) << sc)) != '0)
          corner_cover.sample(SC_DIES);
        if (skew[sc] != skew_last[sc]) skew_increase[sc] <= skew[sc] > skew_last[sc];
        if (restart[sc]) skew_restart_cover.sample(skew_increase[sc]);
        for (int pol = 0; pol < NUM_POL; pol++) begin
          if (slip[sc][pol]) slip_cover.sample(pol, residual[sc][pol]);
        end
        if (adapt_mode[sc] != mode_last[sc]) adapt_mode_cover.sample(adapt_mode[sc]);
        if (switch_to_dd[sc]) adapt_event_cover.sample(SWITCH_TO_DD);
        if (fall_back[sc]) adapt_event_cover.sample(FALL_BACK);
        if (reseed[sc]) adapt_event_cover.sample(RESEED);
      end

      if (reference != reference_last)
        handover_cover.sample(3'(reference) == preferred, 3'(reference_last) == preferred);

      if (!weights_zero && wrap_last == 2'b01 && common_phase[PHASE_W-1-:2] == 2'b10)
        corner_cover.sample(WRAP_UP);
      if (!weights_zero && wrap_last == 2'b10 && common_phase[PHASE_W-1-:2] == 2'b01)
        corner_cover.sample(WRAP_DOWN);
      if (disagree && !disagree_last) corner_cover.sample(QUADRANT_DISAGREE);
      if (max_skew && !max_skew_last) corner_cover.sample(MAX_SKEW);
      if ($countones(slip) != 0 && $countones(slip) <= NUM_POL) begin
        for (int sc = 0; sc < NUM_SC; sc++) begin
          if (slip[sc] != '0 && $countones(slip) == $countones(slip[sc]))
            corner_cover.sample(SLIP_ONE);
        end
      end
    end

    // the reset value of every mode is in use once the datapath leaves reset
    if (rst_n && !running) begin
      for (int sc = 0; sc < NUM_SC; sc++) adapt_mode_cover.sample(adapt_mode[sc]);
    end
  end

endmodule
