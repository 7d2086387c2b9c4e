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

  logic tracking;
  logic [1:0] predicted;
  logic [1:0] residual;

  assign tracking = check && in_sync && !restart;
  assign predicted = quadrant_of(lfsr[LFSR_W-1] ^ lfsr[LFSR_W-2], lfsr[LFSR_W-2] ^ lfsr[LFSR_W-3]);
  assign residual = quadrant_of(sign_i, sign_q) - correction - predicted;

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
    past_sum <= correction + residual;
    past_correction <= correction;
  end

`ifdef FORMAL
  logic residual_ok;
  logic slip_ok;
  logic hold_ok;

  // a pilot checked in sync adds its residual modulo 4
  assign residual_ok = !past_valid || !past_tracking || correction == past_sum;

  // one slip pulse for each pilot checked in sync with a residual, and none otherwise
  assign slip_ok = slip == (tracking && residual != 2'd0);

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
  else $error("correction %0d after a residual, expected %0d", correction, past_sum);

  pilot_slip_once :
  assert property (@(posedge clk) disable iff (!rst_n) slip == (tracking && residual != 2'd0))
  else $error("slip pulse %0b at a pilot with residual %0d", slip, residual);

  pilot_correction_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && correction != past_correction |-> past_check && (past_sync_now || in_sync))
  else $error("correction changed outside a pilot in sync");
`endif

endmodule

bind mh_slice_pilot mh_slice_pilot_formal u_mh_slice_pilot_formal (
    .clk       (clk),
    .rst_n     (rst_n),
    .check     (check),
    .restart   (restart),
    .sign_i    (sign_i),
    .sign_q    (sign_q),
    .lfsr      (lfsr),
    .correction(correction),
    .in_sync   (in_sync),
    .slip      (slip)
);
