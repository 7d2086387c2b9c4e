module tb_csr
  import mh_pkg::*;
#(
    parameter int NUM_SC = 1
);

  localparam logic [APB_ADDR_W-1:0] COMMIT_ADDR = APB_ADDR_W'('h004);
  localparam logic [APB_ADDR_W-1:0] STATUS_ADDR = APB_ADDR_W'('h008);
  localparam logic [APB_ADDR_W-1:0] MISALIGNED_ADDR = APB_ADDR_W'('h00E);
  localparam logic [APB_ADDR_W-1:0] REF_CFG_ADDR = APB_ADDR_W'('h010);
  localparam logic [APB_ADDR_W-1:0] SC_BASE_ADDR = APB_ADDR_W'('h100);
  localparam int SC_STRIDE = 'h20;
  localparam int SC_UNMAPPED_OFFSET = 'h1C;
  localparam logic [APB_DATA_W-1:0] STATUS_FIELDS = APB_DATA_W'('h77);

  logic clk = 1'b0;
  logic rst_n;
  logic presetn;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic marker;

  mh_cfg_if #(.NUM_SC(NUM_SC)) cfg ();
  mh_status_if #(.NUM_SC(NUM_SC)) status ();

  assign status.fo_locked = 1'b0;
  assign status.fo_freq = '0;
  assign status.phase_valid = 1'b0;
  assign status.reference_sc = '0;
  assign status.mode = '0;
  assign status.acquiring = '0;
  assign status.tracking = '0;
  assign status.failed = '0;
  assign status.pilot_sync = '0;
  assign status.snr = '0;
  assign status.weight = '0;
  assign status.offset = '0;
  assign status.slip = '0;
  assign status.reseed = '0;
  assign status.coef = '0;

  always #1 clk = ~clk;

  mh_csr #(
      .NUM_SC(NUM_SC)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .paddr    (paddr),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (3'b000),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .cfg_if   (cfg),
      .status_if(status),
      .marker   (marker)
  );

  mh_tb_cover_apb u_cover_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .presetn       (presetn),
      .access_done   (pready),
      .access_write  (pwrite),
      .access_error  (pslverr),
      .access_mapped (dut.access_mapped),
      .commit_write  (dut.commit_write),
      .frame_position(dut.frame_count)
  );

  // Superframe position and commit request by the rules of the register port: the count restarts
  // in the first clock after rst_n rises, whose reset commit takes any request, a completed write of
  // 1 to COMMIT.REQ is taken by the next boundary and presetn drops it.
  int   errors = 0;
  int   commits = 0;
  int   frame;
  logic pending;
  logic rst_n_last;

  always @(posedge clk) begin
    logic requested;
    requested = pending || (pready && pwrite && paddr == COMMIT_ADDR && pstrb[0] && pwdata[0]);
    rst_n_last <= rst_n;
    if (!rst_n) frame <= 0;
    else frame <= (frame + 1) % SUPERFRAME_CLOCKS;
    if (!presetn || (rst_n && !rst_n_last)) begin
      pending <= 1'b0;
    end else if (rst_n && rst_n_last && frame == SUPERFRAME_CLOCKS - 1) begin
      pending <= 1'b0;
    end else begin
      pending <= requested;
    end
    if (rst_n && rst_n_last && frame != 0 && marker) begin
      $display("unit_csr: marker at superframe position %0d", frame);
      errors++;
    end
  end

  // a boundary commits exactly when a request is pending from the clock before
  logic expect_marker;

  always @(posedge clk) begin
    expect_marker <= presetn && rst_n && frame == SUPERFRAME_CLOCKS - 1
        && (pending || (pready && pwrite && paddr == COMMIT_ADDR && pstrb[0] && pwdata[0]));
    if (rst_n && rst_n_last && frame == 0) begin
      if (marker !== expect_marker) begin
        $display("unit_csr: marker %b at the boundary at %0t, expected %b", marker, $time,
                 expect_marker);
        errors++;
      end
      if (marker) commits++;
    end
  end

  logic [APB_DATA_W-1:0] read_data;

  task automatic access (input logic write, input logic [APB_ADDR_W-1:0] address,
                         input logic [APB_DATA_W-1:0] data, input logic expect_error);
    paddr <= address;
    pwrite <= write;
    pwdata <= data;
    pstrb <= write ? 4'hF : 4'h0;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    read_data = prdata;
    if (pslverr !== expect_error) begin
      $display("unit_csr: pslverr %b at 0x%03h, expected %b", pslverr, address, expect_error);
      errors++;
    end
    if (!write && expect_error && prdata !== '0) begin
      $display("unit_csr: prdata 0x%08h with an error", prdata);
      errors++;
    end
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // the access phase of the next access comes two clocks after the call returns
  task automatic wait_position(input int position);
    while ((frame + 2) % SUPERFRAME_CLOCKS != position) @(posedge clk);
  endtask

  initial begin
    int expected_commits;
    rst_n = 1'b0;
    presetn = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    repeat (4) @(posedge clk);

    // register port out of reset first, with the datapath held in reset
    presetn <= 1'b1;
    @(posedge clk);
    access (1'b0, MISALIGNED_ADDR, '0, 1'b1);
    access (1'b1, COMMIT_ADDR, 32'h1, 1'b0);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    access (1'b1, STATUS_ADDR, 32'h1, 1'b1);

    // a commit request completing in every position that accepts a write
    expected_commits = 0;
    for (int position = 2; position < SUPERFRAME_CLOCKS; position++) begin
      wait_position(position);
      access (1'b1, COMMIT_ADDR, 32'h1, 1'b0);
      if (frame != position) begin
        $display("unit_csr: commit write for position %0d completed in position %0d", position,
                 frame);
        errors++;
      end
      expected_commits++;
      while (frame != 1) @(posedge clk);
    end

    // a write waits through positions 0 and 1 and completes in position 2
    wait_position(0);
    access (1'b1, REF_CFG_ADDR, 32'h1, 1'b0);
    if (frame != 2) begin
      $display("unit_csr: write in the hold window completed in position %0d", frame);
      errors++;
    end

    // every offset of a subcarrier at or above NUM_SC, and the unused offset of each present one
    for (int sc = 0; sc < 8; sc++) begin
      for (int offset = 0; offset < SC_STRIDE; offset += 4) begin
        access (1'b0, SC_BASE_ADDR + APB_ADDR_W'(sc * SC_STRIDE + offset), '0,
                sc >= NUM_SC || offset == SC_UNMAPPED_OFFSET);
        @(posedge clk);
      end
    end

    // bits of STATUS outside its fields read zero
    access (1'b0, STATUS_ADDR, '0, 1'b0);
    @(posedge clk);
    if ((read_data & ~STATUS_FIELDS) != '0) begin
      $display("unit_csr: STATUS 0x%08h has bits set outside its fields", read_data);
      errors++;
    end

    // error responses as the first access after each reset alone
    presetn <= 1'b0;
    repeat (2) @(posedge clk);
    presetn <= 1'b1;
    @(posedge clk);
    access (1'b1, MISALIGNED_ADDR, 32'h1, 1'b1);
    presetn <= 1'b0;
    repeat (2) @(posedge clk);
    presetn <= 1'b1;
    @(posedge clk);
    access (1'b1, STATUS_ADDR, 32'h1, 1'b1);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    access (1'b0, MISALIGNED_ADDR, '0, 1'b1);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    access (1'b1, MISALIGNED_ADDR, 32'h1, 1'b1);
    repeat (4) @(posedge clk);

    if (commits < expected_commits) begin
      $display("unit_csr: %0d commits for %0d requests", commits, expected_commits);
      errors++;
    end
    if (errors == 0) $display("unit_csr PASSED");
    else $display("unit_csr FAILED with %0d errors", errors);
    $finish;
  end

endmodule
