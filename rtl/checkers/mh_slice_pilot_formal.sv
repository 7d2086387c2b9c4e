module mh_slice_pilot_formal
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic check,
    input logic skip,
    input logic restart,
    input logic qualified,
    input logic sign_i,
    input logic sign_q,
    input logic [PILOT_COUNT_W-1:0] loss_count,

    input logic [    LFSR_W-1:0] lfsr,
    input logic [QUADRANT_W-1:0] correction,
    input logic                  in_sync,
    input logic                  reported,
    input logic                  slip
);

  // quadrant of a sign pair, 1 for a negative component
  function automatic logic [1:0] quadrant_of(logic negative_i, logic negative_q);
    case ({
      negative_i, negative_q
    })
      2'b00:   return 2'd0;
      2'b10:   return 2'd1;
      2'b11:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic [1:0] prediction_of(logic [LFSR_W-1:0] state);
    return quadrant_of(state[LFSR_W-1] ^ state[LFSR_W-2], state[LFSR_W-2] ^ state[LFSR_W-3]);
  endfunction

  // the sequence one pilot on, two LFSR steps
  function automatic logic [LFSR_W-1:0] stepped(logic [LFSR_W-1:0] state);
    logic [LFSR_W-1:0] next;
    next = state;
    for (int bit_step = 0; bit_step < 2; bit_step++) begin
      next = {next[LFSR_W-2:0], next[LFSR_W-1] ^ next[LFSR_W-2]};
    end
    return next;
  endfunction

  // residual of the tracked sequence and the correction it leaves
  logic pilot;
  logic dropped;
  logic sync_now;
  logic tracking;
  logic failing;
  logic [1:0] residual;
  logic [1:0] corrected;

  assign pilot     = check || skip;
  assign sync_now  = in_sync && !restart;
  assign dropped   = pilot && !sync_now && !qualified;
  assign tracking  = check && sync_now;
  assign residual  = quadrant_of(sign_i, sign_q) - correction - prediction_of(lfsr);
  assign failing   = tracking && residual != 2'd0;
  assign corrected = correction + residual;

  // checks of the current sync: the last one failed, the last pilot was a failed check, the
  // last pilot passed right after one, and eight passed in a row
  logic last_failed;
  logic just_failed;
  logic recovery;
  logic [3:0] run;
  logic confirmed;

  assign confirmed = run == 4'd8;

  always_ff @(posedge clk) begin
    if (!rst_n || !sync_now) begin
      last_failed <= 1'b0;
      just_failed <= 1'b0;
      recovery <= 1'b0;
      run <= '0;
    end else if (tracking) begin
      last_failed <= failing;
      just_failed <= failing;
      recovery <= !failing && just_failed;
      if (!confirmed) run <= failing ? 4'd0 : run + 4'd1;
    end else if (skip) begin
      just_failed <= 1'b0;
      recovery <= 1'b0;
    end
  end

  // previous clock
  logic past_valid;
  logic past_check;
  logic past_tracking;
  logic past_pilot_in_sync;
  logic past_sync_now;
  logic past_dropped;
  logic past_false_exit;
  logic past_isolated;
  logic [1:0] past_sum;
  logic [1:0] past_correction;
  logic [LFSR_W-1:0] past_stepped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
    past_check <= check;
    past_tracking <= tracking;
    past_pilot_in_sync <= (check || skip) && sync_now;
    past_sync_now <= sync_now;
    past_dropped <= dropped;
    past_false_exit <= failing && recovery && !confirmed;
    past_isolated <= failing && !last_failed && (!recovery || confirmed) && loss_count >= PILOT_COUNT_W'(2);
    past_sum <= corrected;
    past_correction <= correction;
    past_stepped <= stepped(lfsr);
  end

`ifdef FORMAL
  logic residual_ok;
  logic slip_ok;
  logic hold_ok;
  logic sequence_ok;
  logic drop_ok;
  logic exit_ok;
  logic keep_ok;
  logic report_ok;

  // a pilot checked in sync adds its residual modulo 4
  assign residual_ok = !past_valid || !past_tracking || correction == past_sum;

  // one slip pulse for each pilot checked in sync with a residual, and none otherwise
  assign slip_ok = slip == (failing && confirmed);

  // the correction moves only at a pilot checked in sync or at the pilot that declares sync
  assign hold_ok = !past_valid || correction == past_correction || (past_check && (past_sync_now || in_sync));

  // in sync every pilot, checked or skipped, moves the sequence on by one pilot
  assign sequence_ok = !past_valid || !past_pilot_in_sync || lfsr == past_stepped;

  // out of sync, a pilot without signal declares no sync and keeps the correction
  assign drop_ok = !past_valid || !past_dropped || (!in_sync && correction == past_correction);

  // before confirmation, a failure after a single pass that followed a failure ends sync
  assign exit_ok = !past_valid || !past_false_exit || !in_sync;

  // a failure after a pass keeps sync when LOSS_COUNT is 2 or more, unless it ends a young recovery
  assign keep_ok = !past_valid || !past_isolated || in_sync;

  // only a sync that has passed eight checks in a row is reported
  assign report_ok = reported == (in_sync && confirmed);
`endif

`ifdef FORMAL_PILOT_RESIDUAL
  assert property (@(posedge clk) !rst_n || residual_ok);
`elsif FORMAL_PILOT_SLIP
  assert property (@(posedge clk) !rst_n || slip_ok);
`elsif FORMAL_PILOT_HOLD
  assert property (@(posedge clk) !rst_n || hold_ok);
`elsif FORMAL_PILOT_SEQUENCE
  assert property (@(posedge clk) !rst_n || sequence_ok);
`elsif FORMAL_PILOT_DROP
  assert property (@(posedge clk) !rst_n || drop_ok);
`elsif FORMAL_PILOT_EXIT
  assert property (@(posedge clk) !rst_n || exit_ok);
`elsif FORMAL_PILOT_KEEP
  assert property (@(posedge clk) !rst_n || keep_ok);
`elsif FORMAL_PILOT_REPORT
  assert property (@(posedge clk) !rst_n || report_ok);
`elsif FORMAL
`else
  pilot_residual :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && past_tracking |-> correction == past_sum)
  else $error("correction %0d after a pilot in sync, expected %0d", correction, past_sum);

  pilot_slip_once :
  assert property (@(posedge clk) disable iff (!rst_n) slip == (failing && confirmed))
  else $error("slip pulse %0b at a pilot with residual %0d", slip, residual);

  pilot_correction_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && correction != past_correction |-> past_check && (past_sync_now || in_sync))
  else $error("correction changed outside a pilot in sync");

  pilot_sequence_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && past_pilot_in_sync |-> lfsr == past_stepped)
  else $error("sequence state did not take one step at a pilot in sync");

  pilot_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && past_dropped |-> !in_sync && correction == past_correction)
  else $error("a pilot without signal kept sync or moved the correction");

  pilot_false_exit :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && past_false_exit |-> !in_sync)
  else $error("sync kept after a failure that followed a recovery");

  pilot_isolated_keep :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && past_isolated |-> in_sync)
  else $error("sync lost at an isolated failure");

  pilot_report :
  assert property (@(posedge clk) disable iff (!rst_n) reported == (in_sync && confirmed))
  else $error("sync reported %0b, confirmed %0b", reported, in_sync && confirmed);
`endif

endmodule

bind mh_slice_pilot mh_slice_pilot_formal u_mh_slice_pilot_formal (
    .clk       (clk),
    .rst_n     (rst_n),
    .check     (check),
    .skip      (skip),
    .restart   (restart),
    .qualified (qualified),
    .sign_i    (sign_i),
    .sign_q    (sign_q),
    .loss_count(loss_count),
    .lfsr      (lfsr),
    .correction(correction),
    .in_sync   (in_sync),
    .reported  (reported),
    .slip      (slip)
);
