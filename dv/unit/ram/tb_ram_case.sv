module tb_ram_case #(
    parameter  int WIDTH        = 8,
    parameter  int DEPTH        = 8,
    // macro index the wrapper must pick, or -1 for flops
    parameter  int EXPECT_MACRO = -1,
    localparam int ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic run,

    output int errors,
    output int checks,
    output int form_errors
);

  logic write_enable;
  logic [ADDR_W-1:0] write_address;
  logic [WIDTH-1:0] write_data;
  logic read_enable;
  logic [ADDR_W-1:0] read_address;
  logic [WIDTH-1:0] read_data;

  mh_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

  // form chosen by the wrapper
  if (EXPECT_MACRO < 0) begin : g_expect_flops
    initial form_errors = ($bits(u_ram.g_flops.memory[0]) == WIDTH) ? 0 : 1;
  end else begin : g_expect_macros
    initial form_errors = (u_ram.g_macros.MACRO == EXPECT_MACRO) ? 0 : 1;
  end

  // behavioural reference
  logic [WIDTH-1:0] reference[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_valid;
  logic [DEPTH-1:0] written;
  logic expected_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int low = 0; low < WIDTH; low += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // stimulus on the falling edge, reads of the word being written are steered away
  int read_burst;

  initial begin
    write_enable = 1'b0;
    read_enable = 1'b0;
    write_address = '0;
    read_address = '0;
    write_data = '0;
    read_burst = 0;
    forever begin
      @(negedge clk);
      if (run) begin
        write_enable = $urandom_range(3) != 0;
        write_address = ADDR_W'($urandom_range(DEPTH - 1));
        write_data = random_word();
        if (read_burst == 0) begin
          read_burst  = $urandom_range(6) + 1;
          read_enable = !read_enable;
        end
        read_burst--;
        read_address = ADDR_W'($urandom_range(DEPTH - 1));
        if (write_enable && read_enable && read_address == write_address) begin
          read_address = (read_address == ADDR_W'(DEPTH - 1)) ? '0 : read_address + 1'b1;
        end
      end else begin
        write_enable = 1'b0;
        read_enable  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      reference[write_address] <= write_data;
    end
  end

  initial begin
    expected_valid = 1'b0;
    expected_known = 1'b0;
    written = '0;
    errors = 0;
    checks = 0;
    forever begin
      @(posedge clk);
      if (read_enable) begin
        expected = reference[read_address];
        expected_known = written[read_address];
        expected_valid = 1'b1;
      end
      if (write_enable) begin
        written[write_address] = 1'b1;
      end
      @(negedge clk);
      if (expected_valid && expected_known) begin
        checks++;
        if (read_data !== expected) begin
          errors++;
          if (errors <= 5) begin
            $display("ram %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
          end
        end
      end
    end
  end

endmodule
