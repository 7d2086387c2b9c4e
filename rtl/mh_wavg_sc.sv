module mh_wavg_sc
  import mh_pkg::*;
  import mh_wavg_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        [NUM_LANES-1:0]             in_valid,
    input  lane_phase_t                             in_phase,
    input  logic        [NUM_LANES-1:0][QUAL_W-1:0] in_quality,
    input  logic        [NUM_LANES-1:0][ TAG_W-1:0] in_tag,
    input  logic        [NUM_LANES-1:0]             in_pilot,
    input  logic                                    in_restart,
    input  logic                                    in_quiet,
    input  logic                                    enable,
    input  logic                                    threshold_new,
    input  logic        [   QUAL_W-1:0]             outlier_quality_new,
    input  logic        [   QUAL_W-1:0]             outlier_quality_held,
    input  logic        [         15:0]             anchor_quality_new,
    input  logic        [         15:0]             anchor_quality_held,
    output logic        [NUM_LANES-1:0]             can_anchor,
    output logic        [NUM_LANES-1:0]             carries_signal,
    output logic        [NUM_LANES-1:0]             could_contribute,
    input  lane_phase_t                             anchor,
    input  logic        [NUM_LANES-1:0]             anchor_is_subcarrier,
    input  logic        [          7:0]             outlier_phase,

    input  logic [WEIGHT_USE_W-1:0]                    weight,
    output logic [   NUM_LANES-1:0][AVG_PRODUCT_W-1:0] product,
    output logic [   NUM_LANES-1:0]                    contributes,

    input  lane_phase_t common_phase,
    input  logic        counting,
    input  logic        first_word,
    input  logic        boundary,
    output logic        stage_pilot,

    input  logic                        decide,
    input  logic                        update_offset,
    input  logic                        offset_applied,
    input  logic                        is_reference,
    input  logic                        locked,
    input  logic                        acquiring,
    input  logic                        request,
    input  logic   [RESTORE_WAIT_W-1:0] request_wait,
    input  logic                        enabled,
    input  logic   [               4:0] min_valid,
    input  logic   [              15:0] var_threshold,
    input  logic   [HEALTH_COUNT_W-1:0] fail_count,
    input  logic   [HEALTH_COUNT_W-1:0] restore_count,
    input  logic   [               3:0] track_shift,
    output logic   [         VAR_W-1:0] variance,
    output logic                        has_blocks,
    output logic                        fresh,
    output logic                        healthy,
    output logic                        settled,
    output logic                        live,
    output logic                        active,
    output logic                        failed,
    output logic                        may_carry,
    output phase_t                      offset,

    output logic        [NUM_LANES-1:0]            out_valid,
    output lane_phase_t                            out_phase,
    output logic        [NUM_LANES-1:0][TAG_W-1:0] out_tag,
    output logic        [NUM_LANES-1:0]            out_pilot,
    output logic                                   out_restart
);

  localparam int STAGE_DELAY = PSI_LAG_WORDS;
  localparam int OUT_DELAY = LAT_WAVG;
  localparam int LIMIT_W = DEV_W + 1;
  localparam int QUAL_PRODUCT_W = QUAL_SUM_W + COUNT_RECIP_W;
  localparam int DEV_PRODUCT_W = DEV_SUM_W + COUNT_RECIP_W + 1;
  localparam int QUAL_MEAN_W = QUAL_PRODUCT_W - COUNT_RECIP_SHIFT;
  localparam int ROUND_HALF = 1 << (COUNT_RECIP_SHIFT - 1);
  localparam int STEP_W = DEV_W + 8;

  typedef enum logic [1:0] {
    TRACKING,
    RESTORING,
    FAILED
  } health_t;

  typedef logic signed [DEV_W-1:0] dev_t;

  // deviation from the anchor of the lane
  dev_t [NUM_LANES-1:0] deviation;
  logic [NUM_LANES-1:0] lane_ok;
  logic [NUM_LANES-1:0] anchored;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      deviation[lane] <= DEV_W'(in_phase[lane] - anchor[lane]);
    end
  end

  // lanes that are ok on arrival
  logic excluded;
  logic [NUM_LANES-1:0] lane_ok_now;
  logic [NUM_LANES-1:0] within_outlier;

  // Both thresholds are compared and the result is selected, so the commit marker that picks
  // the new configuration reaches the anchor choice after the comparators rather than before.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      within_outlier[lane] = threshold_new ? in_quality[lane] <= outlier_quality_new :
          in_quality[lane] <= outlier_quality_held;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_ok_now[lane] = in_valid[lane] && enable && !excluded && within_outlier[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_ok  <= '0;
      anchored <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_ok[lane] <= lane_ok_now[lane];
      end
      anchored <= anchor_is_subcarrier;
    end
  end

  // phase outliers, tested only against a subcarrier's own phase
  logic [NUM_LANES-1:0] keep;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [LIMIT_W-1:0] magnitude;

      magnitude = deviation[lane][DEV_W-1] ? LIMIT_W'(-deviation[lane]) : LIMIT_W'(deviation[lane]);
      keep[lane] = lane_ok[lane] && !fresh && (!anchored[lane] || magnitude <= {1'b0, outlier_phase, 2'b00});
    end
  end

  // weighted products
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      product[lane] <= keep[lane] ? AVG_PRODUCT_W'($signed({1'b0, weight}) * deviation[lane]) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contributes <= '0;
    end else begin
      contributes <= keep & {NUM_LANES{weight != '0}};
    end
  end

  // lane 0 and the pilot flag wait for the common phase of their word
  typedef struct packed {
    logic usable;
    logic pilot;
    logic quiet;
  } stage_flags_t;

  typedef struct packed {
    phase_t phase;
    logic [QUAL_W-1:0] quality;
  } stage_data_t;

  stage_flags_t [STAGE_DELAY-1:0] flags_pipe;
  stage_data_t  [STAGE_DELAY-1:0] data_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags_pipe <= '0;
    end else begin
      flags_pipe <= {
        flags_pipe[STAGE_DELAY-2:0],
        stage_flags_t
'{usable: in_valid[0] && enable, pilot: |(in_valid & in_pilot), quiet: in_quiet}
      };
    end
  end

  always_ff @(posedge clk) begin
    data_pipe <= {
      data_pipe[STAGE_DELAY-2:0], stage_data_t'{phase: in_phase[0], quality: in_quality[0]}
    };
  end

  assign stage_pilot = flags_pipe[STAGE_DELAY-1].pilot;

  // interval statistics of lane 0
  logic [BLOCK_COUNT_W-1:0] blocks;
  logic [QUAL_SUM_W-1:0] quality_sum;
  logic signed [DEV_SUM_W-1:0] deviation_sum;
  dev_t base;
  logic have_base;

  logic take;
  logic fresh_base;
  dev_t raw;
  dev_t base_now;
  dev_t track_deviation;
  logic [BLOCK_COUNT_W-1:0] blocks_next;
  logic [QUAL_SUM_W-1:0] quality_sum_next;
  logic signed [DEV_SUM_W-1:0] deviation_sum_next;

  always_comb begin
    take = counting && flags_pipe[STAGE_DELAY-1].usable;
    fresh_base = first_word || !have_base;
    raw = DEV_W'(data_pipe[STAGE_DELAY-1].phase - common_phase[0]);
    base_now = fresh_base ? raw : base;
    track_deviation = raw - base_now;

    blocks_next = first_word ? '0 : blocks;
    quality_sum_next = first_word ? '0 : quality_sum;
    deviation_sum_next = first_word ? '0 : deviation_sum;
    if (take) begin
      blocks_next = blocks_next + 1'b1;
      quality_sum_next = quality_sum_next + QUAL_SUM_W'(data_pipe[STAGE_DELAY-1].quality);
      deviation_sum_next = deviation_sum_next + DEV_SUM_W'($signed(track_deviation));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks <= '0;
      quality_sum <= '0;
      deviation_sum <= '0;
      base <= '0;
      have_base <= 1'b0;
    end else if (counting) begin
      blocks <= blocks_next;
      quality_sum <= quality_sum_next;
      deviation_sum <= deviation_sum_next;
      if (take) base <= base_now;
      have_base <= take || (have_base && !first_word);
    end
  end

  // the window of a quiet restart and the next one are not judged
  logic [1:0] unjudged_left;
  logic [1:0] unjudged_now;
  logic snap_unjudged;

  assign unjudged_now = flags_pipe[STAGE_DELAY-1].quiet ? 2'd2 : unjudged_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unjudged_left <= '0;
      snap_unjudged <= 1'b0;
    end else if (boundary) begin
      unjudged_left <= unjudged_now == '0 ? '0 : unjudged_now - 1'b1;
      snap_unjudged <= unjudged_now != '0;
    end else begin
      unjudged_left <= unjudged_now;
    end
  end

  // interval snapshot
  logic [BLOCK_COUNT_W-1:0] snap_blocks;
  logic [QUAL_SUM_W-1:0] snap_quality;
  logic signed [DEV_SUM_W-1:0] snap_deviation;
  dev_t snap_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_blocks <= '0;
      snap_quality <= '0;
      snap_deviation <= '0;
      snap_base <= '0;
    end else if (boundary) begin
      snap_blocks <= blocks_next;
      snap_quality <= quality_sum_next;
      snap_deviation <= deviation_sum_next;
      snap_base <= take ? base_now : base;
    end
  end

  // variance and mean deviation, recomputed every clock from the snapshot
  logic [COUNT_RECIP_W-1:0] count_recip;
  logic [QUAL_PRODUCT_W-1:0] quality_product;
  logic signed [DEV_PRODUCT_W-1:0] deviation_product;

  assign count_recip = snap_blocks == '0 ? '0 : COUNT_RECIP[4'(snap_blocks-1'b1)];

  always_ff @(posedge clk) begin
    quality_product   <= snap_quality * count_recip;
    deviation_product <= snap_deviation * $signed({1'b0, count_recip});
  end

  logic [QUAL_MEAN_W-1:0] quality_mean;
  logic [VAR_W-1:0] variance_next;
  logic signed [DEV_W-1:0] mean_deviation;

  always_comb begin
    quality_mean = QUAL_MEAN_W'((quality_product + QUAL_PRODUCT_W'(ROUND_HALF)) >> COUNT_RECIP_SHIFT);
    if (snap_blocks == '0 || quality_mean > QUAL_MEAN_W'(VAR_MAX)) begin
      variance_next = VAR_W'(VAR_MAX);
    end else if (quality_mean < QUAL_MEAN_W'(VAR_FLOOR)) begin
      variance_next = VAR_W'(VAR_FLOOR);
    end else begin
      variance_next = quality_mean[VAR_W-1:0];
    end
  end

  // the low ten bits of the base plus the mean are the mean modulo a quarter turn
  always_ff @(posedge clk) begin
    variance <= variance_next;
    mean_deviation <= snap_blocks == '0 ? '0
        : snap_base + DEV_W'((deviation_product + DEV_PRODUCT_W'(ROUND_HALF)) >>> COUNT_RECIP_SHIFT);
  end

  assign has_blocks = snap_blocks != '0;

  // health
  health_t state;
  logic [HEALTH_COUNT_W-1:0] fail_run;
  logic [HEALTH_COUNT_W-1:0] restore_run;
  logic pending;
  logic [RESTORE_WAIT_W-1:0] wait_left;
  logic [RESTORE_WAIT_W-1:0] wait_down;
  logic high_run;
  logic decided_enable;
  logic decided_acquiring;
  logic decided_low;
  logic was_tracking;
  logic became_tracking;
  logic settling;
  logic [1:0] settle;
  logic [1:0] settle_before;
  logic refining;

  logic low;
  logic high;
  logic bad;
  logic good;
  logic [HEALTH_COUNT_W-1:0] fail_limit;
  logic [HEALTH_COUNT_W-1:0] restore_limit;
  logic [HEALTH_COUNT_W-1:0] fail_run_up;
  logic [HEALTH_COUNT_W-1:0] restore_run_up;

  assign low = snap_blocks == '0 || snap_blocks < min_valid;
  assign high = variance > VAR_W'(var_threshold);
  assign bad = low || (locked && high);
  assign good = locked && !low && !high;
  assign fail_limit = fail_count == '0 ? HEALTH_COUNT_W'(1) : fail_count;
  assign restore_limit = restore_count == '0 ? HEALTH_COUNT_W'(1) : restore_count;
  assign fail_run_up = fail_run + 1'b1;
  assign restore_run_up = restore_run + 1'b1;

  // outcome of a decision for the settle count
  logic to_restoring;
  logic to_tracking;
  logic stays_tracking;

  assign to_restoring = !enabled || acquiring || (pending && state != FAILED);
  assign to_tracking = !to_restoring && !snap_unjudged && state == RESTORING && !bad;
  assign stays_tracking = !to_restoring && state == TRACKING
      && !(!snap_unjudged && bad && fail_run_up >= fail_limit);

  // a fresh offset is refined only from an interval that is not bad, and a fresh reference is not refined
  logic refine_due;
  logic refine_now;

  assign refine_due = stays_tracking && settle == 2'd1 && !is_reference;
  assign refine_now = refine_due && !bad;

  // a request is taken only once the words before its change have left the next window
  assign wait_down  = wait_left == '0 ? '0 : wait_left - 1'b1;

  // a request in the decision clock outlives that clock's clear, and a new request never shortens the wait
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending   <= 1'b0;
      wait_left <= '0;
    end else begin
      pending <= (pending && !(decide && wait_left == '0)) || request;
      if (request && wait_down < request_wait) begin
        wait_left <= request_wait;
      end else begin
        wait_left <= wait_down;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RESTORING;
      fail_run <= '0;
      restore_run <= '0;
      decided_enable <= 1'b0;
      decided_acquiring <= 1'b0;
      decided_low <= 1'b1;
      was_tracking <= 1'b0;
      became_tracking <= 1'b0;
      high_run <= 1'b0;
    end else if (decide) begin
      decided_enable <= enabled;
      decided_acquiring <= acquiring;
      decided_low <= low;
      was_tracking <= state == TRACKING;
      became_tracking <= 1'b0;
      if (to_restoring) begin
        state <= RESTORING;
        fail_run <= '0;
        restore_run <= '0;
        high_run <= 1'b0;
      end else if (snap_unjudged) begin
        // state, counts and high flag hold
      end else if (state == FAILED) begin
        if (good && restore_run_up >= restore_limit) begin
          state <= RESTORING;
          restore_run <= '0;
        end else if (good) begin
          restore_run <= restore_run_up;
        end else if (bad) begin
          restore_run <= '0;
        end
      end else if (bad) begin
        if (fail_run_up >= fail_limit) begin
          state <= FAILED;
          fail_run <= '0;
          restore_run <= '0;
          high_run <= 1'b0;
        end else begin
          fail_run <= fail_run_up;
          high_run <= high_run || high;
        end
      end else if (state == RESTORING) begin
        state <= TRACKING;
        fail_run <= '0;
        high_run <= 1'b0;
        became_tracking <= 1'b1;
      end else if (good) begin
        fail_run <= '0;
        high_run <= 1'b0;
      end
    end
  end

  // A re-initialized offset is refined from the second interval after it, because the first one
  // still holds words that carried the old offset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= '0;
      settle_before <= '0;
      refining <= 1'b0;
      settling <= 1'b0;
    end else if (decide) begin
      settle_before <= settle;
      refining <= refine_now;
      if (to_tracking) begin
        settle <= 2'd2;
      end else if (refine_due && bad) begin
        settle <= settle;
      end else if (stays_tracking && settle != '0) begin
        settle <= settle - 1'b1;
      end else if (!stays_tracking) begin
        settle <= '0;
      end
      settling <= to_tracking || refine_now;
    end else if (offset_applied) begin
      settling <= 1'b0;
    end
  end

  assign fresh = settle != '0;
  assign healthy = decided_enable && !decided_acquiring && state == TRACKING;
  assign settled = healthy && !fresh;
  assign live = decided_enable && !decided_acquiring && state != FAILED;
  assign active = settled && !decided_low;
  assign failed = state == FAILED;

  // a subcarrier whose equalizer has just changed stays out until its re-initialized offset is in use
  assign excluded = pending || state == RESTORING || acquiring || settling;

  // lanes that may anchor the average
  logic [NUM_LANES-1:0] quiet;
  logic noisy;
  logic noisy_block;
  logic [NOISY_LATE_CLOCKS-1:0] noisy_late;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      quiet[lane] = threshold_new ? in_quality[lane] <= QUAL_W'(anchor_quality_new) :
          in_quality[lane] <= QUAL_W'(anchor_quality_held);
      can_anchor[lane] = lane_ok_now[lane] && quiet[lane] && !noisy && live && !high_run;
    end
  end

  // anchor by signal alone, whatever the state, and signal that could enter the average
  logic open_to_average;

  assign open_to_average = !fresh && weight != '0;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      carries_signal[lane] = in_valid[lane] && enable && quiet[lane] && !noisy;
      could_contribute[lane] = lane_ok_now[lane] && quiet[lane] && !noisy && open_to_average;
    end
  end

  // one block above the threshold keeps the subcarrier from anchoring until an interval that is not high
  assign noisy_block = |(in_valid & ~quiet) && enable;

  // blocks of the words after the window's last one must not be cleared by the decision on that window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      noisy <= 1'b0;
      noisy_late <= '0;
    end else begin
      noisy <= (noisy && !(decide && !high && noisy_late == '0)) || noisy_block;
      noisy_late <= {noisy_late[NOISY_LATE_CLOCKS-2:0], noisy_block};
    end
  end

  // a subcarrier that keeps its skew stops a mass skew change only when it could take over
  assign may_carry = live && !noisy && !high_run && !excluded && !fresh;

  // offset tracker
  phase_t track_step;

  always_comb begin
    if (track_shift == '0) begin
      track_step = phase_t'(mean_deviation);
    end else begin
      track_step = phase_t'((STEP_W'(mean_deviation) + (STEP_W'(1) <<< (track_shift - 1'b1)))
          >>> track_shift);
    end
  end

  logic full_step;
  logic skip_step;

  assign full_step = became_tracking || refining;
  assign skip_step = settle_before != '0 || is_reference;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset <= '0;
    end else if (update_offset) begin
      if (full_step) begin
        offset <= offset + phase_t'(mean_deviation);
      end else if (was_tracking && state == TRACKING && !skip_step) begin
        offset <= offset + track_step;
      end
    end
  end

  // phase to mh_slice, with the word's flags delayed to meet it
  typedef struct packed {
    logic [NUM_LANES-1:0] valid;
    logic [NUM_LANES-1:0][TAG_W-1:0] tag;
    logic [NUM_LANES-1:0] pilot;
    logic restart;
  } word_flags_t;

  word_flags_t [OUT_DELAY-1:0] word_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_pipe <= '0;
    end else begin
      word_pipe <= {
        word_pipe[OUT_DELAY-2:0],
        word_flags_t'{valid: in_valid, tag: in_tag, pilot: in_pilot, restart: in_restart}
      };
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      out_phase[lane] <= common_phase[lane] + offset;
    end
  end

  assign out_valid = word_pipe[OUT_DELAY-1].valid;
  assign out_tag = word_pipe[OUT_DELAY-1].tag;
  assign out_pilot = word_pipe[OUT_DELAY-1].pilot;
  assign out_restart = word_pipe[OUT_DELAY-1].restart;

endmodule
