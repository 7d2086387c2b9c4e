`timescale 1ns / 1ps

module tb_gate_reset
  import mh_pkg::*;
#(
    parameter int NUM_SC = 1,
    parameter int RESET_CLOCKS = 16,
    parameter int CHECK_CLOCKS = 200
);

  logic clk = 1'b0;
  logic rst_n;
  logic presetn;
  // flat vectors, because Icarus does not index packed arrays with a variable
  localparam int SAMPLE_BITS = NUM_SC * NUM_POL * SAMPLES_PER_WORD * SAMPLE_W;

  logic [NUM_SC-1:0] in_valid;
  logic [NUM_SC*NUM_LANES-1:0] in_pilot;
  logic [SAMPLE_BITS-1:0] in_i;
  logic [SAMPLE_BITS-1:0] in_q;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;

  wire [NUM_SC*NUM_LANES-1:0] out_valid;
  wire [NUM_SC*NUM_LANES-1:0] out_pilot;
  wire [NUM_SC*NUM_POL*NUM_LANES*SOFT_W-1:0] out_i;
  wire [NUM_SC*NUM_POL*NUM_LANES*SOFT_W-1:0] out_q;
  wire [NUM_SC*NUM_POL*NUM_LANES*HARD_W-1:0] out_hard;
  wire [APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;

  integer cycle;
  integer unknowns = 0;
  integer reads = 0;
  logic read_done;

  always #1 clk = ~clk;
  always @(posedge clk) read_done <= psel && penable && pready;

  mh_cpr dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .in_valid (in_valid),
      .in_pilot (in_pilot),
      .in_i     (in_i),
      .in_q     (in_q),
      .out_valid(out_valid),
      .out_pilot(out_pilot),
      .out_i    (out_i),
      .out_q    (out_q),
      .out_hard (out_hard),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr)
  );

  // random words, at most one pilot per word
  task automatic drive_inputs;
    for (int sc = 0; sc < NUM_SC; sc++) begin
      in_valid[sc] = $urandom % 4 != 0;
      in_pilot[sc*NUM_LANES+:NUM_LANES] = $urandom % 8 == 0 ? 1 << ($urandom % NUM_LANES) : 0;
    end
    for (int s = 0; s < SAMPLE_BITS / SAMPLE_W; s++) begin
      in_i[s*SAMPLE_W+:SAMPLE_W] = $urandom;
      in_q[s*SAMPLE_W+:SAMPLE_W] = $urandom;
    end
  endtask

  // back-to-back reads of random registers
  task automatic drive_apb(input bit active);
    if (!active) begin
      psel = 1'b0;
      penable = 1'b0;
    end else if (!psel || read_done) begin
      psel = 1'b1;
      penable = 1'b0;
      paddr = APB_ADDR_W'($urandom) & ~APB_ADDR_W'(3);
      reads = reads + 1;
    end else begin
      penable = 1'b1;
    end
  endtask

  task automatic unknown(input string name);
    unknowns = unknowns + 1;
    if (unknowns <= 10)
      $display("clock %0d after reset: %s unknown, out_valid %b pready %b pslverr %b prdata %h", cycle, name,
               out_valid, pready, pslverr, prdata);
  endtask

  // control outputs, and the data of every valid lane
  task automatic check_outputs;
    if ($isunknown(out_valid)) unknown("out_valid");
    if ($isunknown(out_pilot)) unknown("out_pilot");
    if ($isunknown(pready)) unknown("pready");
    if ($isunknown(pslverr)) unknown("pslverr");
    if ($isunknown(prdata)) unknown("prdata");
    for (int sc = 0; sc < NUM_SC; sc++)
      for (int pol = 0; pol < NUM_POL; pol++)
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          int index = (sc * NUM_POL + pol) * NUM_LANES + lane;
          if (out_valid[sc*NUM_LANES+lane] === 1'b1 &&
              $isunknown({out_i[index*SOFT_W+:SOFT_W], out_q[index*SOFT_W+:SOFT_W], out_hard[index*HARD_W+:HARD_W]}))
            unknown($sformatf("data of sc %0d pol %0d lane %0d", sc, pol, lane));
        end
  endtask

  initial begin
    rst_n = 1'b0;
    presetn = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    paddr = '0;
    drive_apb(0);
    for (cycle = 0; cycle < RESET_CLOCKS; cycle++) begin
      drive_inputs();
      @(negedge clk);
    end
    rst_n = 1'b1;
    presetn = 1'b1;
    for (cycle = 0; cycle < CHECK_CLOCKS; cycle++) begin
      drive_inputs();
      drive_apb(1);
      @(negedge clk);
      check_outputs();
    end
    if (unknowns == 0) $display("reset check: pass, %0d clocks and %0d register reads", CHECK_CLOCKS, reads);
    else $display("reset check: FAIL, %0d unknown outputs", unknowns);
    $finish;
  end

endmodule
