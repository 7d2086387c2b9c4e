module mh_slice_pilot
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     check,
    input logic                     skip,
    input logic                     restart,
    input logic                     qualified,
    input logic                     sign_i,
    input logic                     sign_q,
    input logic [PILOT_COUNT_W-1:0] sync_count,
    input logic [PILOT_COUNT_W-1:0] loss_count,

    output logic [QUADRANT_W-1:0] correction,
    output logic [QUADRANT_W-1:0] next_correction,
    output logic                  in_sync,
    output logic                  reported,
    output logic                  slip
);

  typedef logic [LFSR_W-1:0] sequence_t;
  typedef logic [QUADRANT_W-1:0] quadrant_t;
  typedef logic [PILOT_COUNT_W-1:0] count_t;
  typedef logic [PILOT_FILL_W-1:0] fill_t;

  localparam count_t COUNT_MAX = '1;
  localparam int CONFIRM_PASSES = 8;
  localparam int CONFIRM_W = $clog2(CONFIRM_PASSES + 1);

  typedef logic [CONFIRM_W-1:0] passes_t;

  // sign pair (i, q) to quadrant, counted counter-clockwise
  function automatic quadrant_t to_quadrant(logic [1:0] bits);
    return {bits[0], bits[1] ^ bits[0]};
  endfunction

  function automatic logic [1:0] to_bits(quadrant_t quadrant);
    return {quadrant[1] ^ quadrant[0], quadrant[1]};
  endfunction

  function automatic logic [1:0] predict(sequence_t state);
    return {state[LFSR_W-1] ^ state[LFSR_W-2], state[LFSR_W-2] ^ state[LFSR_W-3]};
  endfunction

  function automatic sequence_t advance(sequence_t state, logic [1:0] bits);
    return sequence_t'({state, bits});
  endfunction

  function automatic sequence_t step(sequence_t state);
    return advance(state, predict(state));
  endfunction

  function automatic count_t increment(count_t count);
    return count == COUNT_MAX ? count : count + 1'b1;
  endfunction

  function automatic logic reaches(count_t count, count_t limit);
    return {1'b0, count} + 1'b1 >= {1'b0, (limit == '0 ? count_t'(1) : limit)};
  endfunction

  fill_t fill;
  sequence_t [NUM_HYPOTHESES-1:0] history;
  count_t [NUM_HYPOTHESES-1:0] hits;
  count_t failures;
  logic failed_last;
  logic recovered;
  passes_t passes;
  sequence_t lfsr;

  // a restart clears acquisition ahead of the pilot of its own word
  logic sync_now;
  logic dropped;
  fill_t fill_now;
  count_t failures_now;
  logic failed_last_now;
  logic recovered_now;
  passes_t passes_now;
  logic fill_done;

  assign sync_now = in_sync && !restart;
  assign failures_now = restart ? '0 : failures;
  assign failed_last_now = failed_last && !restart;
  assign recovered_now = recovered && !restart;
  assign passes_now = restart ? '0 : passes;

  // out of sync, a pilot without signal is dropped and collects nothing
  assign dropped = (check || skip) && !sync_now && !qualified;
  assign fill_now = restart || dropped ? '0 : fill;
  assign fill_done = fill_now == fill_t'(PILOT_FILL);

  // decode and predict under each hypothesis
  quadrant_t quadrant;
  logic [NUM_HYPOTHESES-1:0][1:0] decoded;
  logic [NUM_HYPOTHESES-1:0] matched;
  logic [NUM_HYPOTHESES-1:0] ready;
  count_t [NUM_HYPOTHESES-1:0] hits_next;

  assign quadrant = to_quadrant({sign_i, sign_q});

  always_comb begin
    for (int h = 0; h < NUM_HYPOTHESES; h++) begin
      decoded[h] = to_bits(quadrant - QUADRANT_W'(h));
      matched[h] = fill_done && decoded[h] == predict(history[h]);
      ready[h] = matched[h] && reaches(hits[h], sync_count);
      hits_next[h] = matched[h] ? increment(hits[h]) : '0;
    end
  end

  // a wrong hypothesis a quarter turn off matches about one pilot in four, so a tie waits
  quadrant_t winner;
  logic declare;

  assign declare = ready != '0 && (ready & (ready - 1'b1)) == '0;

  always_comb begin
    winner = '0;
    for (int h = 0; h < NUM_HYPOTHESES; h++) begin
      if (ready[h]) winner = QUADRANT_W'(h);
    end
  end

  // residual of the tracked sequence
  logic [1:0] predicted;
  quadrant_t tracked;
  logic failed;
  logic lost;

  assign predicted = predict(lfsr);
  assign tracked = quadrant - to_quadrant(predicted);
  assign failed = check && sync_now && tracked != correction;

  // only a confirmed sync is reported and counts slips, and before confirmation a failure right
  // after a recovery marks a sequence that was never real
  logic confirmed;

  assign confirmed = passes_now == passes_t'(CONFIRM_PASSES);
  assign reported = in_sync && passes == passes_t'(CONFIRM_PASSES);
  assign slip = failed && confirmed;
  assign lost = failed && ((recovered_now && !confirmed) || reaches(failures_now, loss_count));

  always_comb begin
    next_correction = correction;
    if (check && sync_now) next_correction = tracked;
    else if (check && qualified && declare) next_correction = winner;
  end

  // pilot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_sync <= 1'b0;
      correction <= '0;
      fill <= '0;
      history <= '0;
      hits <= '0;
      failures <= '0;
      failed_last <= 1'b0;
      recovered <= 1'b0;
      passes <= '0;
      lfsr <= '0;
    end else begin
      in_sync <= sync_now;
      correction <= next_correction;
      fill <= fill_now;
      failures <= failures_now;
      failed_last <= failed_last_now;
      recovered <= recovered_now;
      passes <= passes_now;
      if (check && sync_now) begin
        lfsr <= step(lfsr);
        failures <= failed ? increment(failures_now) : '0;
        failed_last <= failed;
        recovered <= !failed && failed_last_now;
        if (!confirmed) passes <= failed ? '0 : passes_now + 1'b1;
        if (lost) begin
          in_sync <= 1'b0;
          fill <= '0;
          hits <= '0;
          failures <= '0;
          failed_last <= 1'b0;
          recovered <= 1'b0;
          passes <= '0;
        end
      end else if (check && qualified) begin
        for (int h = 0; h < NUM_HYPOTHESES; h++) begin
          history[h] <= advance(history[h], decoded[h]);
        end
        if (!fill_done) fill <= fill_now + 1'b1;
        hits <= hits_next;
        if (declare) begin
          in_sync <= 1'b1;
          lfsr <= advance(history[winner], decoded[winner]);
        end
      end else if (skip && sync_now) begin
        lfsr <= step(lfsr);
        failed_last <= 1'b0;
        recovered <= 1'b0;
      end else if (skip && fill_done) begin
        for (int h = 0; h < NUM_HYPOTHESES; h++) begin
          history[h] <= step(history[h]);
        end
      end else if (skip) begin
        fill <= '0;
      end
    end
  end

endmodule
