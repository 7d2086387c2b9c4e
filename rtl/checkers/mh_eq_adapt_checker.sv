module mh_eq_adapt_checker
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           [MODE_W-1:0] cfg_mode,
    input logic                        load,
    input coef_set_t                   load_coef,
    input logic                        update,
    input logic                        hold,
    input logic                        reseed,
    input logic                        align_write,
    input coef_set_t                   coef,
    input coef_pair_set_t              pair,
    input logic           [MODE_W-1:0] mode,
    input logic                        locked,
    input logic                        boundary,
    input logic                        align_start,
    input logic                        restore,
    input logic                        reseed_pulse,
    input logic                        reseed_align,
    input logic                        check_sample,
    input logic                        check_result,
    input logic                        degenerate
);

  localparam int PAIR_W = COEF_W + 1;

  logic was_running;
  logic update_q;
  logic update_qq;
  logic load_q;
  logic hold_q;
  logic reseed_q;
  logic align_write_q;
  logic [MODE_W-1:0] mode_q;
  logic align_mode;
  logic align_mode_q;
  logic restore_q;
  logic reseed_align_q;
  logic locked_q;
  logic [1:0] boundaries_since_reseed;
  logic reseed_waiting;
  logic locked_last;
  logic [5:0] clocks_since_write;
  logic checked;
  logic found_degenerate;
  logic aligning;
  coef_set_t load_coef_q;
  coef_set_t coef_q;

  // values of the previous clock, used only when rst_n was high in it
  always_ff @(posedge clk) begin
    was_running <= rst_n;
    update_q <= update;
    update_qq <= update_q;
    load_q <= load;
    hold_q <= hold;
    reseed_q <= reseed;
    align_write_q <= align_write;
    mode_q <= mode;
    align_mode_q <= align_mode;
    restore_q <= restore;
    reseed_align_q <= reseed_align;
    locked_q <= locked;
    load_coef_q <= load_coef;
    coef_q <= coef;
  end

  assign align_mode = cfg_mode != MODE_FROZEN;

  // coefficient sums for the three-multiply product
  for (genvar row = 0; row < NUM_ROWS; row++) begin : g_row
    for (genvar tap = 0; tap < NUM_TAPS; tap++) begin : g_tap
      a_pair_sum :
      assert property (@(posedge clk) disable iff (!rst_n)
          pair[row][tap].sum == PAIR_W'(coef[row][tap].re) + PAIR_W'(coef[row][tap].im));

      a_pair_diff :
      assert property (@(posedge clk) disable iff (!rst_n)
          pair[row][tap].diff == PAIR_W'(coef[row][tap].im) - PAIR_W'(coef[row][tap].re));
    end
  end

  // load wins over update, re-seed and rotation
  a_load_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running && load_q |-> coef == load_coef_q);

  // the taps move only for a reason
  a_no_change_without_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running && !load_q && !update_qq && !reseed_q && !align_write_q |-> coef == coef_q);

  a_second_row_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running && hold_q && !load_q && !align_write_q |->
      coef[ROW_YX] == coef_q[ROW_YX] && coef[ROW_YY] == coef_q[ROW_YY]);

  // frozen taps are never re-seeded
  a_reseed_mode :
  assert property (@(posedge clk) disable iff (!rst_n) reseed |-> cfg_mode != MODE_FROZEN);

  // check result of this interval, void after a load from its sample clock on
  always_ff @(posedge clk) begin
    if (!rst_n || load || boundary) begin
      checked <= 1'b0;
      found_degenerate <= 1'b0;
    end else begin
      if (check_sample) checked <= 1'b1;
      if (check_result && checked && degenerate) found_degenerate <= 1'b1;
    end
  end

  // an alignment waits or runs from its re-seed or start to its derotation
  always_ff @(posedge clk) begin
    if (!rst_n || load || !align_mode || align_write) begin
      aligning <= 1'b0;
    end else if (reseed || align_start) begin
      aligning <= 1'b1;
    end
  end

  // CMA, DD-LMS and automatic mode in either phase re-seed alike
  a_reseed_made :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary && found_degenerate && !load && align_mode && !aligning |-> reseed);

  a_reseed_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      reseed |-> boundary && found_degenerate && !aligning);

  a_reseed_not_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) reseed |-> !load);

  a_reseed_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) was_running |-> reseed_pulse == reseed_q);

  // mode in use
  a_mode_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) mode != MODE_AUTO);

  a_mode_configured :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_mode != MODE_AUTO |-> mode == cfg_mode);

  a_update_needs_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running && update |-> mode_q == MODE_CMA || mode_q == MODE_DD);

  // no decision-directed step without frequency lock
  a_dd_update_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running && update && mode_q == MODE_DD |-> locked_q);

  // every rotation of the second rows is reported to the averaging
  a_restore_after_alignment :
  assert property (@(posedge clk) disable iff (!rst_n) align_write && !load |=> restore);

  // only a load or a configured frozen mode cancels the alignment
  a_alignment_mode :
  assert property (@(posedge clk) disable iff (!rst_n) align_start || align_write |-> align_mode);

  a_alignment_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n) was_running && hold |-> align_mode_q);

  a_alignment_goes_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running && hold_q && !load_q && align_mode_q && !align_write_q |-> hold);

  // re-seeded rows count as acquiring until the restore of their alignment
  a_reseed_align_set :
  assert property (@(posedge clk) disable iff (!rst_n) reseed |=> reseed_align);

  a_reseed_align_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running && reseed_align_q && align_write_q && !load_q |-> reseed_align && restore);

  a_reseed_align_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      was_running && reseed_align_q && !reseed_align |->
      load_q || !align_mode_q || (restore_q && !hold_q));

  // the alignment after a re-seed measures only intervals of the re-seeded rows
  always_ff @(posedge clk) begin
    if (!rst_n || load || !align_mode) begin
      boundaries_since_reseed <= '1;
    end else if (reseed) begin
      boundaries_since_reseed <= '0;
    end else if (boundary && boundaries_since_reseed != '1) begin
      boundaries_since_reseed <= boundaries_since_reseed + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || load || !align_mode || align_start) begin
      reseed_waiting <= 1'b0;
    end else if (reseed) begin
      reseed_waiting <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_last <= 1'b0;
    end else if (boundary) begin
      locked_last <= locked;
    end
  end

  a_no_alignment_in_reseed_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_start |-> !reseed && boundaries_since_reseed >= 2'd2);

  // the wait ends at the first boundary that closes two locked intervals
  a_reseed_alignment_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_start && reseed_waiting |-> locked && locked_last);

  a_alignment_after_reseed_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary && reseed_waiting && boundaries_since_reseed >= 2'd2 && locked && locked_last &&
      !load && align_mode |-> align_start);

  // a change to DD-LMS just after a derotation would measure the old rows again
  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      clocks_since_write <= '1;
    end else if (align_write) begin
      clocks_since_write <= '0;
    end else if (clocks_since_write != '1) begin
      clocks_since_write <= clocks_since_write + 1'b1;
    end
  end

  a_no_alignment_after_derotation :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_start && !reseed_waiting |-> clocks_since_write >= 6'd32);

endmodule

bind mh_eq_adapt_sc mh_eq_adapt_checker u_eq_adapt_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_mode    (cfg_mode),
    .load        (load),
    .load_coef   (load_coef),
    .update      (update),
    .hold        (hold),
    .reseed      (reseed),
    .align_write (align_write),
    .coef        (coef),
    .pair        (pair),
    .mode        (mode),
    .locked      (locked),
    .boundary    (boundary),
    .align_start (align_start),
    .restore     (restore),
    .reseed_pulse(reseed_pulse),
    .reseed_align(reseed_align),
    .check_sample(check_sample),
    .check_result(check_result),
    .degenerate  (degenerate)
);
