module mh_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input logic              write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic [ WIDTH-1:0] write_data,

    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data
);

  // the synthesis flow refuses a flop array above this size
  localparam int MAX_FLOP_BITS = 4096;

  // register-file macros, area in hundredths of um2
  localparam int NUM_MACROS = 3;
  localparam int MACRO_DEPTHS[NUM_MACROS] = '{32, 64, 128};
  localparam int MACRO_WIDTHS[NUM_MACROS] = '{46, 64, 64};
  localparam int MACRO_AREAS[NUM_MACROS] = '{8241, 22932, 27519};

  // smallest total area over whole tiles
  function automatic int smallest_macro();
    int best = 0;
    int best_area = 0;
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      int columns = (WIDTH + MACRO_WIDTHS[macro] - 1) / MACRO_WIDTHS[macro];
      int rows = (DEPTH + MACRO_DEPTHS[macro] - 1) / MACRO_DEPTHS[macro];
      if (macro == 0 || columns * rows * MACRO_AREAS[macro] < best_area) begin
        best = macro;
        best_area = columns * rows * MACRO_AREAS[macro];
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = WIDTH * DEPTH > MAX_FLOP_BITS;

  if (!USE_MACRO) begin : g_flops
    // contents are never reset, so every read must be qualified by a reset valid bit
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    // a read of the address written in the same clock is undefined, a macro may return either word
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_address];
      end
    end

  end else begin : g_macros
    localparam int MACRO = smallest_macro();
    localparam int MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_write_address;
    logic [MACRO_ADDR_W-1:0] macro_read_address;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] read_row_q;
    logic [PADDED_W-1:0] padded_write_data;
    logic [ROWS-1:0][PADDED_W-1:0] row_data;
    logic read_pending;
    logic [WIDTH-1:0] held_data;

    // address split
    if (ROWS > 1) begin : g_rows
      assign macro_write_address = write_address[MACRO_ADDR_W-1:0];
      assign macro_read_address  = read_address[MACRO_ADDR_W-1:0];
      assign write_row           = write_address[ADDR_W-1:MACRO_ADDR_W];
      assign read_row            = read_address[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_write_address = MACRO_ADDR_W'(write_address);
      assign macro_read_address  = MACRO_ADDR_W'(read_address);
      assign write_row           = '0;
      assign read_row            = '0;
    end

    assign padded_write_data = PADDED_W'(write_data);

    // tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = write_enable && write_row == ROW_W'(row);
      assign row_read  = read_enable && read_row == ROW_W'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int LOW = column * MACRO_WIDTH;

        if (MACRO == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .raddr_in (macro_read_address),
              .ren_in   (row_read),
              .rdata_out(row_data[row][LOW+:MACRO_WIDTH]),
              .waddr_in (macro_write_address),
              .wen_in   (row_write),
              .wdata_in (padded_write_data[LOW+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end else if (MACRO == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .raddr_in (macro_read_address),
              .ren_in   (row_read),
              .rdata_out(row_data[row][LOW+:MACRO_WIDTH]),
              .waddr_in (macro_write_address),
              .wen_in   (row_write),
              .wdata_in (padded_write_data[LOW+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .raddr_in (macro_read_address),
              .ren_in   (row_read),
              .rdata_out(row_data[row][LOW+:MACRO_WIDTH]),
              .waddr_in (macro_write_address),
              .wen_in   (row_write),
              .wdata_in (padded_write_data[LOW+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end
      end
    end

    // The macro output is defined only in the clock after a read, so it is
    // held here until the next read, as the flop form does. Like the read
    // data, the pending flag needs no reset: until the first read the output
    // is undefined in both forms.
    always_ff @(posedge clk) begin
      read_pending <= read_enable;
      if (read_enable) begin
        read_row_q <= read_row;
      end
      if (read_pending) begin
        held_data <= row_data[read_row_q][WIDTH-1:0];
      end
    end

    assign read_data = read_pending ? row_data[read_row_q][WIDTH-1:0] : held_data;
  end

endmodule
