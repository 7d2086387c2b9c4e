module mh_eq_adapt_control
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [       MODE_W-1:0] cfg_mode,
    input logic [ADAPT_COUNT_W-1:0] cma_intervals,
    input logic                     boundary,
    input logic                     settled,
    input logic                     locked,
    input logic                     failed,
    input logic                     load,
    input logic                     load_restore,
    input logic                     check_sample,
    input logic                     check_result,
    input logic                     degenerate,

    output logic [MODE_W-1:0] mode,
    output logic              hold,
    output logic              reseed,
    output logic              align_start,
    output logic              align_write,
    output logic              restore,
    output logic              reseed_pulse,
    output logic              reseed_align
);

  localparam int TIMER_W = $clog2(ADAPT_ALIGN_CLOCKS);
  localparam int WAIT_W = $clog2(ADAPT_RESEED_WAIT + 1);
  localparam int SKIP_W = $clog2(ADAPT_ALIGN_SKIP + 1);

  typedef enum logic [1:0] {
    ALIGN_IDLE,
    ALIGN_WAIT,
    ALIGN_RUN
  } align_state_t;

  align_state_t align_state;
  logic [TIMER_W-1:0] align_timer;
  logic [WAIT_W-1:0] align_wait;
  logic dd_phase;
  logic [ADAPT_COUNT_W-1:0] good_count;
  logic check_armed;
  logic reseed_pending;
  logic locked_last;
  logic [SKIP_W-1:0] derotated;

  logic automatic_mode;
  logic good;
  logic [ADAPT_COUNT_W-1:0] count_next;
  logic [ADAPT_COUNT_W-1:0] count_target;
  logic switch_to_dd;
  logic fall_back;
  logic align_mode;
  logic wait_done;
  logic change_align;

  // mode in use
  always_comb begin
    unique case (cfg_mode)
      MODE_FROZEN: mode = MODE_FROZEN;
      MODE_CMA: mode = MODE_CMA;
      MODE_DD: mode = MODE_DD;
      default: mode = dd_phase ? MODE_DD : MODE_CMA;
    endcase
  end

  // automatic switch and fall-back
  assign automatic_mode = cfg_mode == MODE_AUTO;
  assign good = settled && locked;
  assign count_next = !good ? '0 : (good_count == '1) ? good_count : good_count + 1'b1;
  assign count_target = cma_intervals == '0 ? ADAPT_COUNT_W'(1) : cma_intervals;
  assign switch_to_dd = boundary && automatic_mode && !dd_phase && good && count_next >= count_target;
  assign fall_back = boundary && automatic_mode && dd_phase && failed;

  // alignment and re-seed requests
  // A configured frozen mode cancels the alignment at the end of the clock and makes no re-seed,
  // so the derotation is dropped while the rows stay held in that clock.
  assign align_mode = cfg_mode != MODE_FROZEN;
  assign hold = align_state == ALIGN_RUN;
  assign align_write = hold && align_mode && align_timer == TIMER_W'(ADAPT_ALIGN_CLOCKS - 1);
  assign reseed = boundary && !load && reseed_pending && align_mode && align_state == ALIGN_IDLE;

  // A change to DD-LMS at a re-seed or during its wait leaves the alignment to the end of the wait,
  // because the cross sums until then still hold words of the degenerate rows. Nor does a change
  // in the two boundaries after a derotation align, because it would measure the old rows again.
  assign wait_done = align_state == ALIGN_WAIT && align_wait == '0 && locked && locked_last;
  assign change_align = switch_to_dd && align_state == ALIGN_IDLE && !reseed && derotated == '0;
  assign align_start = boundary && !load && align_mode && (wait_done || change_align);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dd_phase   <= 1'b0;
      good_count <= '0;
    end else if (load || !automatic_mode || fall_back) begin
      dd_phase   <= 1'b0;
      good_count <= '0;
    end else if (switch_to_dd) begin
      dd_phase   <= 1'b1;
      good_count <= '0;
    end else if (boundary && !dd_phase) begin
      good_count <= count_next;
    end
  end

  // The alignment after a re-seed skips the next intervals, because they still hold words of the
  // degenerate rows.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_state <= ALIGN_IDLE;
      align_timer <= '0;
      align_wait  <= '0;
    end else if (load || !align_mode) begin
      align_state <= ALIGN_IDLE;
      align_timer <= '0;
      align_wait  <= '0;
    end else if (align_start) begin
      align_state <= ALIGN_RUN;
      align_timer <= '0;
      align_wait  <= '0;
    end else if (reseed) begin
      align_state <= ALIGN_WAIT;
      align_wait  <= WAIT_W'(ADAPT_RESEED_WAIT);
    end else if (align_write) begin
      align_state <= ALIGN_IDLE;
      align_timer <= '0;
    end else if (hold) begin
      align_timer <= align_timer + 1'b1;
    end else if (boundary && align_state == ALIGN_WAIT && align_wait != '0) begin
      align_wait <= align_wait - 1'b1;
    end
  end

  // lock of the previous boundary for the end of the wait
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_last <= 1'b0;
    end else if (boundary) begin
      locked_last <= locked;
    end
  end

  // boundaries left in which a change to DD-LMS does not align
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      derotated <= '0;
    end else if (load) begin
      derotated <= '0;
    end else if (align_write) begin
      derotated <= SKIP_W'(ADAPT_ALIGN_SKIP);
    end else if (boundary && derotated != '0) begin
      derotated <= derotated - 1'b1;
    end
  end

  // A check result belongs to the coefficients of its sample clock, so a load
  // after that clock voids it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_armed <= 1'b0;
      reseed_pending <= 1'b0;
    end else if (load || boundary) begin
      check_armed <= 1'b0;
      reseed_pending <= 1'b0;
    end else begin
      if (check_sample) check_armed <= 1'b1;
      if (check_result && check_armed && degenerate) reseed_pending <= 1'b1;
    end
  end

  // Rows re-seeded but not yet aligned count as acquiring up to the clock of the restore that
  // ends the alignment, because the averaging does not see a request in its own decision clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reseed_align <= 1'b0;
    end else if (load || !align_mode) begin
      reseed_align <= 1'b0;
    end else if (reseed) begin
      reseed_align <= 1'b1;
    end else if (align_state == ALIGN_IDLE) begin
      reseed_align <= 1'b0;
    end
  end

  // pulses to the averaging and the counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restore <= 1'b0;
      reseed_pulse <= 1'b0;
    end else begin
      restore <= (load && load_restore) || (!load && (switch_to_dd || reseed || align_write));
      reseed_pulse <= reseed;
    end
  end

endmodule
