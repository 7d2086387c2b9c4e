module mh_slice_pilot
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     check,
    input logic                     missed,
    input logic                     restart,
    input logic                     sign_i,
    input logic                     sign_q,
    input logic [PILOT_COUNT_W-1:0] sync_count,
    input logic [PILOT_COUNT_W-1:0] loss_count,

    output logic [QUADRANT_W-1:0] correction,
    output logic [QUADRANT_W-1:0] next_correction,
    output logic                  in_sync,
    output logic                  slip
);

  typedef logic [LFSR_W-1:0] sequence_t;
  typedef logic [QUADRANT_W-1:0] quadrant_t;
  typedef logic [PILOT_COUNT_W-1:0] count_t;
  typedef logic [PILOT_FILL_W-1:0] fill_t;

  localparam count_t COUNT_MAX = '1;
  localparam int NUM_BANKS = 2;
  localparam int PAUSED = 0;
  localparam int RUN_ON = 1;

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

  fill_t [NUM_BANKS-1:0] fill;
  sequence_t [NUM_BANKS-1:0][NUM_HYPOTHESES-1:0] history;
  count_t [NUM_BANKS-1:0][NUM_HYPOTHESES-1:0] hits;
  count_t failures;
  sequence_t lfsr;
  sequence_t run_on_lfsr;
  quadrant_t run_on_correction;

  // a restart clears acquisition ahead of the pilot of its own word
  logic sync_now;
  fill_t [NUM_BANKS-1:0] fill_now;
  count_t failures_now;
  logic fill_done;

  assign sync_now = in_sync && !restart;
  assign fill_now = restart ? '0 : fill;
  assign failures_now = restart ? '0 : failures;

  // the paused bank is never less full than the run-on bank
  assign fill_done = fill_now[RUN_ON] == fill_t'(PILOT_FILL);

  // decode and predict under each hypothesis in both banks
  quadrant_t quadrant;
  logic [NUM_HYPOTHESES-1:0][1:0] decoded;
  logic [NUM_BANKS-1:0][NUM_HYPOTHESES-1:0] matched;
  logic [NUM_BANKS-1:0][NUM_HYPOTHESES-1:0] ready;
  count_t [NUM_BANKS-1:0][NUM_HYPOTHESES-1:0] hits_next;

  assign quadrant = to_quadrant({sign_i, sign_q});

  always_comb begin
    for (int h = 0; h < NUM_HYPOTHESES; h++) begin
      decoded[h] = to_bits(quadrant - QUADRANT_W'(h));
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        matched[bank][h] = fill_done && decoded[h] == predict(history[bank][h]);
        ready[bank][h] = matched[bank][h] && reaches(hits[bank][h], sync_count);
        hits_next[bank][h] = matched[bank][h] ? increment(hits[bank][h]) : '0;
      end
    end
  end

  // a wrong hypothesis a quarter turn off matches about one pilot in four, so a tie waits
  logic [NUM_HYPOTHESES-1:0] ready_any;
  quadrant_t winner;
  logic declare;
  sequence_t acquired_paused;
  sequence_t acquired_run_on;

  assign ready_any = ready[PAUSED] | ready[RUN_ON];
  assign declare   = ready_any != '0 && (ready_any & (ready_any - 1'b1)) == '0;

  always_comb begin
    winner = '0;
    for (int h = 0; h < NUM_HYPOTHESES; h++) begin
      if (ready_any[h]) winner = QUADRANT_W'(h);
    end
  end

  // each candidate takes the other bank's history when its own did not qualify
  always_comb begin
    sequence_t from_paused;
    sequence_t from_run_on;
    from_paused = advance(history[PAUSED][winner], decoded[winner]);
    from_run_on = advance(history[RUN_ON][winner], decoded[winner]);
    acquired_paused = ready[PAUSED][winner] ? from_paused : from_run_on;
    acquired_run_on = ready[RUN_ON][winner] ? from_run_on : from_paused;
  end

  // residuals of the paused and run-on candidates
  logic [1:0] predicted;
  logic [1:0] run_on_predicted;
  quadrant_t tracked;
  quadrant_t run_on_tracked;
  logic paused_matches;
  logic run_on_matches;
  logic failed;
  logic lost;

  assign predicted = predict(lfsr);
  assign run_on_predicted = predict(run_on_lfsr);
  assign tracked = quadrant - to_quadrant(predicted);
  assign run_on_tracked = quadrant - to_quadrant(run_on_predicted);
  assign paused_matches = tracked == correction;
  assign run_on_matches = run_on_tracked == run_on_correction;
  assign failed = check && sync_now && !paused_matches && !run_on_matches;
  assign slip = failed;
  assign lost = failed && reaches(failures_now, loss_count);

  always_comb begin
    next_correction = correction;
    if (check && sync_now) begin
      if (paused_matches) next_correction = correction;
      else if (run_on_matches) next_correction = run_on_correction;
      else next_correction = tracked;
    end else if (check && declare) begin
      next_correction = winner;
    end
  end

  // a candidate that mismatches alone takes the other's state
  sequence_t paused_stepped;
  sequence_t run_on_stepped;
  sequence_t paused_next;
  sequence_t run_on_next;
  quadrant_t run_on_correction_next;

  assign paused_stepped = advance(lfsr, predicted);
  assign run_on_stepped = advance(run_on_lfsr, run_on_predicted);

  always_comb begin
    paused_next = paused_stepped;
    run_on_next = run_on_stepped;
    run_on_correction_next = run_on_correction;
    if (paused_matches && !run_on_matches) begin
      run_on_next = paused_stepped;
      run_on_correction_next = correction;
    end else if (run_on_matches && !paused_matches) begin
      paused_next = run_on_stepped;
    end else if (!paused_matches && !run_on_matches) begin
      run_on_correction_next = run_on_tracked;
    end
  end

  // pilot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_sync <= 1'b0;
      correction <= '0;
      run_on_correction <= '0;
      fill <= '0;
      history <= '0;
      hits <= '0;
      failures <= '0;
      lfsr <= '0;
      run_on_lfsr <= '0;
    end else begin
      in_sync <= sync_now;
      correction <= next_correction;
      fill <= fill_now;
      failures <= failures_now;
      if (check && sync_now) begin
        lfsr <= paused_next;
        run_on_lfsr <= run_on_next;
        run_on_correction <= run_on_correction_next;
        failures <= failed ? increment(failures_now) : '0;
        if (lost) begin
          in_sync <= 1'b0;
          fill <= '0;
          hits <= '0;
          failures <= '0;
        end
      end else if (check) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          for (int h = 0; h < NUM_HYPOTHESES; h++) begin
            history[bank][h] <= advance(history[bank][h], decoded[h]);
          end
          if (fill_now[bank] != fill_t'(PILOT_FILL)) fill[bank] <= fill_now[bank] + 1'b1;
        end
        hits <= hits_next;
        if (declare) begin
          in_sync <= 1'b1;
          lfsr <= acquired_paused;
          run_on_lfsr <= acquired_run_on;
          run_on_correction <= winner;
        end
      end else if (missed && sync_now) begin
        run_on_lfsr <= step(run_on_lfsr);
      end else if (missed && fill_done) begin
        for (int h = 0; h < NUM_HYPOTHESES; h++) begin
          history[RUN_ON][h] <= step(history[RUN_ON][h]);
        end
      end else if (missed) begin
        fill[RUN_ON] <= '0;
      end
    end
  end

endmodule
