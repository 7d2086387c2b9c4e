module mh_slice_pilot_checker
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    check,
    input logic                    skip,
    input logic                    sync_now,
    input logic                    in_sync,
    input logic [PILOT_FILL_W-1:0] fill_now,
    input logic [PILOT_FILL_W-1:0] fill,
    input logic [      LFSR_W-1:0] lfsr
);

  // the state one pilot on, two LFSR steps
  logic [LFSR_W-1:0] stepped;
  logic [LFSR_W-1:0] past_stepped;
  logic [LFSR_W-1:0] past_lfsr;

  assign stepped = {
    lfsr[LFSR_W-3:0], lfsr[LFSR_W-1] ^ lfsr[LFSR_W-2], lfsr[LFSR_W-2] ^ lfsr[LFSR_W-3]
  };

  always_ff @(posedge clk) begin
    past_stepped <= stepped;
    past_lfsr <= lfsr;
  end

  a_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= PILOT_FILL_W'(PILOT_FILL));

  // in sync every pilot, checked or skipped, takes the sequence one pilot on
  a_sequence_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_now && (check || skip) |=> lfsr == past_stepped);

  // between pilots the sequence stands still, whatever the gap
  a_sequence_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !check && !skip |=> lfsr == past_lfsr);

  // a skipped pilot cannot be carried into a partly filled history
  a_partial_fill_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip && !check && !sync_now && fill_now != PILOT_FILL_W'(PILOT_FILL) |=> fill == '0);

  // sync is declared only at a checked pilot
  a_sync_at_check :
  assert property (@(posedge clk) disable iff (!rst_n) !sync_now && !check |=> !in_sync);

endmodule

bind mh_slice_pilot mh_slice_pilot_checker u_slice_pilot_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .check   (check),
    .skip    (skip),
    .sync_now(sync_now),
    .in_sync (in_sync),
    .fill_now(fill_now),
    .fill    (fill),
    .lfsr    (lfsr)
);
