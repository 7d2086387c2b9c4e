module tb_ram;

  localparam int NUM_CASES = 5;
  localparam int CYCLES = 20000;

  logic clk;
  logic run;
  int errors[NUM_CASES];
  int checks[NUM_CASES];
  int form_errors[NUM_CASES];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // flops at and below the limit
  tb_ram_case #(
      .WIDTH       (24),
      .DEPTH       (16),
      .EXPECT_MACRO(-1)
  ) u_small (
      .clk        (clk),
      .run        (run),
      .errors     (errors[0]),
      .checks     (checks[0]),
      .form_errors(form_errors[0])
  );

  tb_ram_case #(
      .WIDTH       (64),
      .DEPTH       (64),
      .EXPECT_MACRO(-1)
  ) u_limit (
      .clk        (clk),
      .run        (run),
      .errors     (errors[1]),
      .checks     (checks[1]),
      .form_errors(form_errors[1])
  );

  // one row of 32x46 tiles, the shape of an alignment bank
  tb_ram_case #(
      .WIDTH       (432),
      .DEPTH       (16),
      .EXPECT_MACRO(0)
  ) u_wide (
      .clk        (clk),
      .run        (run),
      .errors     (errors[2]),
      .checks     (checks[2]),
      .form_errors(form_errors[2])
  );

  // two columns of 64x64
  tb_ram_case #(
      .WIDTH       (100),
      .DEPTH       (64),
      .EXPECT_MACRO(1)
  ) u_columns (
      .clk        (clk),
      .run        (run),
      .errors     (errors[3]),
      .checks     (checks[3]),
      .form_errors(form_errors[3])
  );

  // two rows of 128x64 with a depth that is not a power of two
  tb_ram_case #(
      .WIDTH       (40),
      .DEPTH       (200),
      .EXPECT_MACRO(2)
  ) u_rows (
      .clk        (clk),
      .run        (run),
      .errors     (errors[4]),
      .checks     (checks[4]),
      .form_errors(form_errors[4])
  );

  initial begin
    int total_errors;
    run = 1'b0;
    repeat (4) @(posedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);

    total_errors = 0;
    for (int index = 0; index < NUM_CASES; index++) begin
      $display("case %0d: %0d checks, %0d errors, form %s", index, checks[index], errors[index],
               form_errors[index] == 0 ? "as expected" : "wrong");
      total_errors += errors[index] + form_errors[index];
      // a case that checked too little has not shown anything
      if (checks[index] < CYCLES / 4) begin
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("unit_ram PASSED");
    end else begin
      $display("unit_ram FAILED: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
