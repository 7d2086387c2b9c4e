module mh_eq_adapt_delay
  import mh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         in_valid,
    input sample_pair_t in_samples,

    output sample_t [NUM_POL-1:0][ADAPT_WINDOW-1:0] window
);

  localparam int LOOK_BACK = NUM_TAPS - 1 - CENTER_TAP;
  localparam int AHEAD = ADAPT_WINDOW - LOOK_BACK;
  localparam int ADDR_W = $clog2(ADAPT_DELAY_DEPTH);
  localparam int READ_LAG = 20;
  localparam int WINDOW_W = NUM_POL * ADAPT_WINDOW * $bits(sample_t);
  localparam int SLICE_W = 4096 / ADAPT_DELAY_DEPTH;
  localparam int NUM_SLICES = (WINDOW_W + SLICE_W - 1) / SLICE_W;

  typedef sample_t [NUM_POL-1:0][ADAPT_WINDOW-1:0] window_t;

  sample_t [NUM_POL-1:0][AHEAD-1:0] head;
  sample_t [NUM_POL-1:0][LOOK_BACK-1:0] tail;
  sample_t [NUM_POL-1:0][LOOK_BACK-1:0] previous_tail;
  window_t write_window;
  logic [WINDOW_W-1:0] write_bits;
  logic [WINDOW_W-1:0] read_data;
  logic [ADDR_W-1:0] write_address;
  logic [ADDR_W-1:0] read_address;

  // input register
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int index = 0; index < AHEAD; index++) begin
        head[pol][index] <= in_valid ? in_samples[pol][index] : '0;
      end
    end
    previous_tail <= tail;
  end

  // the tail is cleared in reset because word 0 reaches back into it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
    end else begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int index = 0; index < LOOK_BACK; index++) begin
          tail[pol][index] <= in_valid ? in_samples[pol][SAMPLES_PER_WORD-LOOK_BACK+index] : '0;
        end
      end
    end
  end

  // oldest sample first
  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int index = 0; index < LOOK_BACK; index++)
      write_window[pol][index] = previous_tail[pol][index];
      for (int index = 0; index < AHEAD; index++)
      write_window[pol][LOOK_BACK+index] = head[pol][index];
    end
  end

  // The read trails the write by 20 clocks, so the window of a word leaves the
  // memory in the clock its error is registered.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_address <= '0;
    end else begin
      write_address <= write_address + 1'b1;
    end
  end

  assign read_address = write_address - ADDR_W'(READ_LAG);
  assign write_bits   = write_window;

  // slices of at most 4,096 bits, the largest memory the flow accepts
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    localparam int LOW = slice * SLICE_W;
    localparam int WIDTH = (LOW + SLICE_W <= WINDOW_W) ? SLICE_W : WINDOW_W - LOW;

    mh_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(ADAPT_DELAY_DEPTH)
    ) u_ram (
        .clk          (clk),
        .write_enable (1'b1),
        .write_address(write_address),
        .write_data   (write_bits[LOW+:WIDTH]),
        .read_enable  (1'b1),
        .read_address (read_address),
        .read_data    (read_data[LOW+:WIDTH])
    );
  end

  assign window = window_t'(read_data);

endmodule
