module mh_wavg
  import mh_pkg::*;
#(
    parameter int NUM_SC = NUM_SC_MAX
) (
    input logic clk,
    input logic rst_n,
    input logic fo_locked,
    output logic [NUM_SC-1:0] pilot_qualified,

    mh_phase_if.sink    in_if,
    mh_cfg_if.sink      cfg_if,
    mh_adapt_if.sink    adapt_if,
    mh_phase_if.source  out_if,
    mh_health_if.source health_if,
    mh_status_if.wavg   status_if
);

  localparam int JOB_CLOCKS = 33;
  localparam int TREE_SLOTS = 8;
  localparam int SUM_LEVELS = 3;
  localparam int ROUND_SHIFT = WEIGHT_FRAC + RAMP_FRAC;
  localparam int AVG_W = DEV_W + 1;
  localparam int STAGE_DELAY = PSI_LAG_WORDS;
  localparam int ANCHOR_STAGES = SUM_LEVELS + 2;
  localparam int POSITION_W = $clog2(WINDOW_WORDS);

  typedef logic signed [AVG_PRODUCT_W-1:0] product_t;

  // configuration copy, taken with the commit marker at the input
  typedef struct packed {
    logic [NUM_SC-1:0] enable;
    logic [NUM_SC-1:0][SKEW_W-1:0] skew;
    logic [2:0] pref_ref;
    logic [7:0] outlier_phase;
    logic [QUAL_W-1:0] outlier_quality;
    logic [4:0] min_valid;
    logic [3:0] track_shift;
    logic [15:0] var_threshold;
    logic [HEALTH_COUNT_W-1:0] fail_count;
    logic [HEALTH_COUNT_W-1:0] restore_count;
  } wavg_cfg_t;

  wavg_cfg_t committed;
  wavg_cfg_t held;
  logic [NUM_SC-1:0] word_enable;
  logic [7:0] word_outlier_phase;

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      committed.enable[sc] = cfg_if.sc[sc].enable;
      committed.skew[sc]   = cfg_if.sc[sc].skew;
    end
    committed.pref_ref = cfg_if.cpr.pref_ref;
    committed.outlier_phase = cfg_if.cpr.outlier_phase;
    committed.outlier_quality = cfg_if.cpr.outlier_quality;
    committed.min_valid = cfg_if.cpr.min_valid;
    committed.track_shift = cfg_if.cpr.track_shift;
    committed.var_threshold = cfg_if.cpr.var_threshold;
    committed.fail_count = cfg_if.cpr.fail_count;
    committed.restore_count = cfg_if.cpr.restore_count;
  end

  assign word_enable = in_if.marker ? committed.enable : held.enable;
  assign word_outlier_phase = in_if.marker ? committed.outlier_phase : held.outlier_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (in_if.marker) begin
      held <= committed;
    end
  end

  // reference and its live flag, chosen after each decision
  logic [REF_W-1:0] reference;
  logic reference_live;

  // weights in use
  logic [NUM_SC-1:0][WEIGHT_USE_W-1:0] weight_in_use;
  logic weights_zero;

  // common phase, whose lane 3 unwraps the next word and is the last anchor six words on
  lane_phase_t common_phase;

  /* verilator lint_off UNUSEDSIGNAL */
  // lanes whose common phase came from the average rather than a hold, read by the checker and testbench
  logic [NUM_LANES-1:0] common_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  phase_t psi;
  lane_phase_t anchor;
  logic [NUM_LANES-1:0] anchor_is_subcarrier;

  assign psi = common_phase[NUM_LANES-1];

  // per-subcarrier logic
  logic [7:0] outlier_phase;
  logic [NUM_SC-1:0][NUM_LANES-1:0] can_anchor;
  logic [NUM_SC-1:0][NUM_LANES-1:0] carries_signal;
  logic [NUM_SC-1:0][NUM_LANES-1:0] could_contribute;
  logic [NUM_SC-1:0] restore_request;
  logic [NUM_SC-1:0] quiet_restart;
  logic [NUM_SC-1:0][RESTORE_WAIT_W-1:0] request_wait;
  logic [NUM_SC-1:0][NUM_LANES-1:0][AVG_PRODUCT_W-1:0] product;
  logic [NUM_SC-1:0][NUM_LANES-1:0] contributes;
  logic [NUM_SC-1:0] stage_pilot;
  logic [NUM_SC-1:0][VAR_W-1:0] variance;
  logic [NUM_SC-1:0] has_blocks;
  logic [NUM_SC-1:0] fresh;
  logic [NUM_SC-1:0] healthy;
  logic [NUM_SC-1:0] settled;
  logic [NUM_SC-1:0] live;
  logic [NUM_SC-1:0] active;
  logic [NUM_SC-1:0] failed;
  logic [NUM_SC-1:0] may_carry;
  logic [NUM_SC-1:0][PHASE_W-1:0] offset;

  logic counting;
  logic first_word;
  logic boundary;
  logic [JOB_CLOCKS:1] since_boundary;

  for (genvar sc = 0; sc < NUM_SC; sc++) begin : g_sc
    mh_wavg_sc u_sc (
        .clk                 (clk),
        .rst_n               (rst_n),
        .in_valid            (in_if.lane_valid[sc]),
        .in_phase            (in_if.phase[sc]),
        .in_quality          (in_if.quality[sc]),
        .in_tag              (in_if.tag[sc]),
        .in_pilot            (in_if.pilot[sc]),
        .in_restart          (in_if.restart[sc]),
        .in_quiet            (quiet_restart[sc]),
        .enable              (word_enable[sc]),
        .threshold_new       (in_if.marker),
        .outlier_quality_new (committed.outlier_quality),
        .outlier_quality_held(held.outlier_quality),
        .anchor_quality_new  (committed.var_threshold),
        .anchor_quality_held (held.var_threshold),
        .can_anchor          (can_anchor[sc]),
        .carries_signal      (carries_signal[sc]),
        .could_contribute    (could_contribute[sc]),
        .anchor              (anchor),
        .anchor_is_subcarrier(anchor_is_subcarrier),
        .outlier_phase       (outlier_phase),
        .weight              (weight_in_use[sc]),
        .product             (product[sc]),
        .contributes         (contributes[sc]),
        .common_phase        (common_phase),
        .counting            (counting),
        .first_word          (first_word),
        .boundary            (boundary),
        .stage_pilot         (stage_pilot[sc]),
        .decide              (since_boundary[3]),
        .update_offset       (since_boundary[5]),
        .offset_applied      (since_boundary[6]),
        .is_reference        (reference == REF_W'(sc)),
        .locked              (fo_locked),
        .acquiring           (adapt_if.acquiring[sc]),
        .request             (restore_request[sc]),
        .request_wait        (request_wait[sc]),
        .enabled             (held.enable[sc]),
        .min_valid           (held.min_valid),
        .var_threshold       (held.var_threshold),
        .fail_count          (held.fail_count),
        .restore_count       (held.restore_count),
        .track_shift         (held.track_shift),
        .variance            (variance[sc]),
        .has_blocks          (has_blocks[sc]),
        .fresh               (fresh[sc]),
        .healthy             (healthy[sc]),
        .settled             (settled[sc]),
        .live                (live[sc]),
        .active              (active[sc]),
        .failed              (failed[sc]),
        .may_carry           (may_carry[sc]),
        .offset              (offset[sc]),
        .out_valid           (out_if.lane_valid[sc]),
        .out_phase           (out_if.phase[sc]),
        .out_tag             (out_if.tag[sc]),
        .out_pilot           (out_if.pilot[sc]),
        .out_restart         (out_if.restart[sc])
    );
  end

  // pilot qualifier, registered with the phase to mh_slice
  always_ff @(posedge clk) begin
    if (!rst_n) pilot_qualified <= '0;
    else pilot_qualified <= settled & {NUM_SC{fo_locked}};
  end

  // anchor of each lane: the weighted reference, else the lowest weighted settled subcarrier, else the
  // reference, else the lowest subcarrier that can anchor, else the lowest subcarrier that carries
  // signal, else psi. The reference and the last rule need only signal while none could contribute.
  typedef struct packed {
    logic   found;
    phase_t phase;
  } pick_t;

  // lowest-numbered flagged slot, as a tree of pairs to keep the anchor choice shallow
  function automatic pick_t lowest_pick(logic [NUM_SC_MAX-1:0] flags, phase_t [NUM_SC_MAX-1:0] phases);
    pick_t [NUM_SC_MAX-1:0] level;
    for (int slot = 0; slot < NUM_SC_MAX; slot++) level[slot] = '{found: flags[slot], phase: phases[slot]};
    for (int width = NUM_SC_MAX / 2; width >= 1; width /= 2) begin
      for (int slot = 0; slot < width; slot++) begin
        level[slot] = level[2*slot].found ? level[2*slot] : level[2*slot+1];
        level[slot].found = level[2*slot].found || level[2*slot+1].found;
      end
    end
    return level[0];
  endfunction

  logic [NUM_SC_MAX-1:0][NUM_LANES-1:0] anchor_capable;
  logic [NUM_SC_MAX-1:0][NUM_LANES-1:0] signal_capable;
  lane_phase_t [NUM_SC_MAX-1:0] anchor_phase;
  logic [NUM_SC_MAX-1:0] weighted;
  logic [NUM_SC_MAX-1:0] weighted_settled;
  logic [NUM_LANES-1:0] contribution_open;

  always_comb begin
    anchor_capable = '0;
    signal_capable = '0;
    anchor_phase = '0;
    weighted = '0;
    weighted_settled = '0;
    contribution_open = '0;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      anchor_capable[sc] = can_anchor[sc];
      signal_capable[sc] = carries_signal[sc];
      anchor_phase[sc] = in_if.phase[sc];
      weighted[sc] = weight_in_use[sc] != '0;
      weighted_settled[sc] = weighted[sc] && !fresh[sc] && reference != REF_W'(sc);
      contribution_open |= could_contribute[sc];
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [NUM_SC_MAX-1:0] backup_flags;
      logic [NUM_SC_MAX-1:0] fallback_flags;
      logic [NUM_SC_MAX-1:0] signal_flags;
      phase_t [NUM_SC_MAX-1:0] lane_phases;
      pick_t backup;
      pick_t fallback;
      pick_t signal;
      logic reference_capable;
      logic reference_signal;
      logic last_resort;

      for (int sc = 0; sc < NUM_SC_MAX; sc++) begin
        backup_flags[sc] = anchor_capable[sc][lane] && weighted_settled[sc];
        fallback_flags[sc] = anchor_capable[sc][lane] && reference != REF_W'(sc);
        signal_flags[sc] = signal_capable[sc][lane];
        lane_phases[sc] = anchor_phase[sc][lane];
      end
      backup = lowest_pick(backup_flags, lane_phases);
      fallback = lowest_pick(fallback_flags, lane_phases);
      signal = lowest_pick(signal_flags, lane_phases);
      reference_capable = anchor_capable[reference][lane];
      reference_signal = signal_capable[reference][lane];
      last_resort = !contribution_open[lane];

      // a reference without weight yields to a weighted subcarrier, because its offset may be new
      anchor_is_subcarrier[lane] = 1'b1;
      if (reference_capable && (weighted[reference] || !backup.found)) begin
        anchor[lane] = lane_phases[reference];
      end else if (backup.found) begin
        anchor[lane] = backup.phase;
      end else if (last_resort && reference_signal) begin
        anchor[lane] = lane_phases[reference];
      end else if (fallback.found) begin
        anchor[lane] = fallback.phase;
      end else if (last_resort && signal.found) begin
        anchor[lane] = signal.phase;
      end else begin
        anchor_is_subcarrier[lane] = 1'b0;
        anchor[lane] = psi;
      end
    end
  end

  // a commit that changes the skew of the reference and of every other subcarrier that carries the
  // common phase leaves the reference anchoring through its own restart
  logic [NUM_SC-1:0] skew_changes;
  logic [NUM_SC-1:0] carries;
  logic [NUM_SC_MAX-1:0] skew_changes_any;
  logic mass_now;
  logic mass_held;
  logic [REF_W-1:0] mass_reference_held;
  logic mass;
  logic [REF_W-1:0] mass_reference;

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      skew_changes[sc] = committed.skew[sc] != held.skew[sc];
      carries[sc] = weight_in_use[sc] != '0 && may_carry[sc] && reference != REF_W'(sc);
    end
    skew_changes_any = NUM_SC_MAX'(skew_changes);
    mass_now = reference_live && skew_changes_any[reference]
        && (carries & ~skew_changes & committed.enable) == '0;
    mass = in_if.marker ? mass_now : mass_held;
    mass_reference = in_if.marker ? reference : mass_reference_held;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      quiet_restart[sc]   = in_if.restart[sc] && mass && mass_reference == REF_W'(sc);
      restore_request[sc] = adapt_if.restore[sc] || (in_if.restart[sc] && !quiet_restart[sc]);
    end
  end

  // lane 0 of a skewed subcarrier lags its input word by ceil(skew / 4) words, so the wait after an
  // equalizer change grows by that lag, while a restart already comes in output-word time
  logic [NUM_SC-1:0][  SKEW_W:0] skew_rounded;
  logic [NUM_SC-1:0][SKEW_W-2:0] skew_quarters;

  always_comb begin
    for (int sc = 0; sc < NUM_SC; sc++) begin
      skew_rounded[sc]  = {1'b0, committed.skew[sc]} + (SKEW_W + 1)'(3);
      skew_quarters[sc] = skew_rounded[sc][SKEW_W:2];
      request_wait[sc]  = RESTORE_WAIT_W'(RESTORE_WAIT);
      if (adapt_if.restore[sc]) begin
        request_wait[sc] = RESTORE_WAIT_W'(RESTORE_WAIT) + RESTORE_WAIT_W'(skew_quarters[sc]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mass_held <= 1'b0;
      mass_reference_held <= '0;
    end else if (in_if.marker) begin
      mass_held <= mass_now;
      mass_reference_held <= reference;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outlier_phase <= '0;
    end else begin
      outlier_phase <= word_outlier_phase;
    end
  end

  // the anchor travels with its word to the unwrap
  lane_phase_t [ANCHOR_STAGES-1:0] anchor_pipe;
  logic [ANCHOR_STAGES-1:0][NUM_LANES-1:0] anchor_kind_pipe;

  always_ff @(posedge clk) begin
    anchor_pipe <= {anchor_pipe[ANCHOR_STAGES-2:0], anchor};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      anchor_kind_pipe <= '0;
    end else begin
      anchor_kind_pipe <= {anchor_kind_pipe[ANCHOR_STAGES-2:0], anchor_is_subcarrier};
    end
  end

  // sum over the subcarriers, one adder level per clock
  product_t [NUM_LANES-1:0][TREE_SLOTS/2-1:0] pair_sum;
  product_t [NUM_LANES-1:0][TREE_SLOTS/4-1:0] quad_sum;
  logic signed [NUM_LANES-1:0][AVG_W-1:0] average;
  logic [SUM_LEVELS-1:0][NUM_LANES-1:0] any_pipe;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int pair = 0; pair < TREE_SLOTS / 2; pair++) begin
        product_t first;
        product_t second;
        first  = 2 * pair < NUM_SC ? product_t'(product[2*pair][lane]) : '0;
        second = 2 * pair + 1 < NUM_SC ? product_t'(product[2*pair+1][lane]) : '0;
        pair_sum[lane][pair] <= first + second;
      end
      for (int quad = 0; quad < TREE_SLOTS / 4; quad++) begin
        quad_sum[lane][quad] <= pair_sum[lane][2*quad] + pair_sum[lane][2*quad+1];
      end
      average[lane] <= AVG_W'((quad_sum[lane][0] + quad_sum[lane][1]
          + product_t'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
    end
  end

  logic [NUM_LANES-1:0] any_contributes;

  always_comb begin
    any_contributes = '0;
    for (int sc = 0; sc < NUM_SC; sc++) any_contributes |= contributes[sc];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_pipe <= '0;
    end else begin
      any_pipe <= {any_pipe[SUM_LEVELS-2:0], any_contributes};
    end
  end

  // quadrant unwrap against lane 3 of the previous word, or hold when psi anchors and nothing contributes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      common_phase <= '0;
      common_valid <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        phase_t averaged;
        logic signed [DEV_W-1:0] step;
        averaged = anchor_pipe[ANCHOR_STAGES-1][lane] + phase_t'(average[lane]);
        step = DEV_W'(averaged - common_phase[NUM_LANES-1]);
        if (any_pipe[SUM_LEVELS-1][lane] || anchor_kind_pipe[ANCHOR_STAGES-1][lane]) begin
          common_phase[lane] <= common_phase[NUM_LANES-1] + phase_t'(step);
        end else begin
          common_phase[lane] <= common_phase[NUM_LANES-1];
        end
      end
      common_valid <= any_pipe[SUM_LEVELS-1] | anchor_kind_pipe[ANCHOR_STAGES-1];
    end
  end

  // marker to the interval stage and to mh_slice
  logic [STAGE_DELAY-1:0] stage_marker_pipe;
  logic [LAT_WAVG-STAGE_DELAY-1:0] out_marker_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_marker_pipe <= '0;
      out_marker_pipe   <= '0;
    end else begin
      stage_marker_pipe <= {stage_marker_pipe[STAGE_DELAY-2:0], in_if.marker};
      out_marker_pipe   <= stage_marker_pipe[STAGE_DELAY-1];
    end
  end

  assign out_if.marker  = out_marker_pipe[LAT_WAVG-STAGE_DELAY-1];
  assign out_if.quality = '0;

  // interval position, counted from word 0 and rephased by stretching only
  logic [NUM_SC_MAX-1:0] pilot_any;
  logic running;
  logic stretched;
  logic [POSITION_W-1:0] position;
  logic rephase;
  logic [POSITION_W-1:0] word_position;

  assign pilot_any = NUM_SC_MAX'(stage_pilot);

  always_comb begin
    counting = running || stage_marker_pipe[STAGE_DELAY-1];
    rephase = running && !stretched && position != '0 && reference_live && pilot_any[reference];
    word_position = rephase ? '0 : position;
    first_word = counting && word_position == '0;
    boundary = counting && word_position == POSITION_W'(WINDOW_WORDS - 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      stretched <= 1'b0;
      position <= '0;
      since_boundary <= '0;
    end else begin
      running <= counting;
      if (counting) position <= word_position + 1'b1;
      stretched <= !boundary && (stretched || rephase);
      since_boundary <= {since_boundary[JOB_CLOCKS-1:1], boundary};
    end
  end

  // Reference choice in the clock after the decision. A live reference is kept through its own
  // restore, because a subcarrier re-initialized before it carries the error of its fresh offset.
  function automatic logic [REF_W:0] lowest(logic [NUM_SC-1:0] candidates);
    for (int sc = 0; sc < NUM_SC; sc++) begin
      if (candidates[sc]) return {1'b1, REF_W'(sc)};
    end
    return '0;
  endfunction

  logic [NUM_SC_MAX-1:0] settled_any;
  logic [NUM_SC_MAX-1:0] healthy_any;
  logic [NUM_SC_MAX-1:0] live_any;
  logic [REF_W:0] lowest_settled;
  logic [REF_W:0] lowest_healthy;
  logic [REF_W:0] lowest_live;

  assign settled_any = NUM_SC_MAX'(settled);
  assign healthy_any = NUM_SC_MAX'(healthy);
  assign live_any = NUM_SC_MAX'(live);
  assign lowest_settled = lowest(settled);
  assign lowest_healthy = lowest(healthy);
  assign lowest_live = lowest(live);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference <= '0;
      reference_live <= 1'b0;
    end else if (since_boundary[4]) begin
      reference_live <= 1'b1;
      if (settled_any[held.pref_ref]) begin
        reference <= REF_W'(held.pref_ref);
      end else if (lowest_settled[REF_W]) begin
        reference <= lowest_settled[REF_W-1:0];
      end else if (reference_live && live_any[reference]) begin
        reference <= reference;
      end else if (healthy_any[held.pref_ref]) begin
        reference <= REF_W'(held.pref_ref);
      end else if (lowest_healthy[REF_W]) begin
        reference <= lowest_healthy[REF_W-1:0];
      end else if (live_any[held.pref_ref]) begin
        reference <= REF_W'(held.pref_ref);
      end else if (lowest_live[REF_W]) begin
        reference <= lowest_live[REF_W-1:0];
      end else begin
        reference_live <= 1'b0;
      end
    end
  end

  // weights
  mh_wavg_weights #(
      .NUM_SC(NUM_SC)
  ) u_weights (
      .clk           (clk),
      .rst_n         (rst_n),
      .since_boundary(since_boundary),
      .variance      (variance),
      .has_blocks    (has_blocks),
      .active        (active),
      .reference     (reference),
      .weight        (weight_in_use),
      .weights_zero  (weights_zero),
      .snr           (status_if.snr)
  );

  // health and status
  assign health_if.failed = failed;
  assign health_if.offset = offset;

  always_comb begin
    status_if.phase_valid = !weights_zero;
    status_if.reference_sc = reference;
    status_if.failed = failed;
    status_if.offset = offset;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      status_if.weight[sc] = weight_in_use[sc][WEIGHT_USE_W-1:RAMP_FRAC];
    end
  end

endmodule
