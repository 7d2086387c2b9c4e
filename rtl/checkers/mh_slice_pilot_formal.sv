module mh_slice_pilot_formal
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic check,
    input logic restart,
    input logic sign_i,
    input logic sign_q,

    input logic [    LFSR_W-1:0] lfsr,
    input logic [QUADRANT_W-1:0] correction,
    input logic [    LFSR_W-1:0] run_on_lfsr,
    input logic [QUADRANT_W-1:0] run_on_correction,
    input logic                  in_sync,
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

  // residuals of the paused and the run-on candidate, and the correction they leave
  logic tracking;
  logic [1:0] residual;
  logic [1:0] run_on_residual;
  logic [1:0] corrected;

  assign tracking = check && in_sync && !restart;
  assign residual = quadrant_of(sign_i, sign_q) - correction - prediction_of(lfsr);
  assign run_on_residual = quadrant_of(
      sign_i, sign_q
  ) - run_on_correction - prediction_of(
      run_on_lfsr
  );

  always_comb begin
    if (residual == 2'd0) corrected = correction;
    else if (run_on_residual == 2'd0) corrected = run_on_correction;
    else corrected = correction + residual;
  end

  // previous clock
  logic past_valid;
  logic past_check;
  logic past_tracking;
  logic past_sync_now;
  logic [1:0] past_sum;
  logic [1:0] past_correction;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
    past_check <= check;
    past_tracking <= tracking;
    past_sync_now <= in_sync && !restart;
    past_sum <= corrected;
    past_correction <= correction;
  end

`ifdef FORMAL
  logic residual_ok;
  logic slip_ok;
  logic hold_ok;

  // a pilot checked in sync keeps a matching candidate or adds the paused residual modulo 4
  assign residual_ok = !past_valid || !past_tracking || correction == past_sum;

  // one slip pulse for each pilot checked in sync that neither candidate matches, and none otherwise
  assign slip_ok = slip == (tracking && residual != 2'd0 && run_on_residual != 2'd0);

  // the correction moves only at a pilot checked in sync or at the pilot that declares sync
  assign hold_ok = !past_valid || correction == past_correction || (past_check && (past_sync_now || in_sync));
`endif

`ifdef FORMAL_PILOT_RESIDUAL
  assert property (@(posedge clk) !rst_n || residual_ok);
`elsif FORMAL_PILOT_SLIP
  assert property (@(posedge clk) !rst_n || slip_ok);
`elsif FORMAL_PILOT_HOLD
  assert property (@(posedge clk) !rst_n || hold_ok);
`elsif FORMAL
`else
  pilot_residual :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && past_tracking |-> correction == past_sum)
  else $error("correction %0d after a pilot in sync, expected %0d", correction, past_sum);

  pilot_slip_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      slip == (tracking && residual != 2'd0 && run_on_residual != 2'd0))
  else
    $error("slip pulse %0b at a pilot with residuals %0d and %0d", slip, residual, run_on_residual);

  pilot_correction_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && correction != past_correction |-> past_check && (past_sync_now || in_sync))
  else $error("correction changed outside a pilot in sync");
`endif

endmodule

bind mh_slice_pilot mh_slice_pilot_formal u_mh_slice_pilot_formal (
    .clk              (clk),
    .rst_n            (rst_n),
    .check            (check),
    .restart          (restart),
    .sign_i           (sign_i),
    .sign_q           (sign_q),
    .lfsr             (lfsr),
    .correction       (correction),
    .run_on_lfsr      (run_on_lfsr),
    .run_on_correction(run_on_correction),
    .in_sync          (in_sync),
    .slip             (slip)
);
