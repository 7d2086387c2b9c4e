module mh_align_data
  import mh_pkg::*;
#(
    localparam int LANE_W = $clog2(NUM_LANES),
    localparam int BACK_W = $clog2(MAX_SKEW_WORDS + 1),
    localparam int WORD_SKEW_W = SKEW_W - LANE_W
) (
    input logic clk,
    input logic rst_n,

    input logic      [NUM_LANES-1:0]            in_valid,
    input logic      [NUM_LANES-1:0]            in_pilot,
    input logic      [NUM_LANES-1:0][TAG_W-1:0] in_tag,
    input sym_pair_t                            in_data,

    input logic [NUM_LANES-1:0] map_allowed,
    input logic [NUM_LANES-1:0] map_held,
    input logic [NUM_LANES-1:0][BACK_W-1:0] map_back,
    input logic [NUM_LANES-1:0][LANE_W-1:0] map_source,
    input logic [WORD_SKEW_W-1:0] map_read_back,

    output logic      [NUM_LANES-1:0]            out_valid,
    output logic      [NUM_LANES-1:0]            out_pilot,
    output logic      [NUM_LANES-1:0][TAG_W-1:0] out_tag,
    output sym_pair_t                            out_data
);

  // the read is issued two clocks before the output, and the map is registered one clock after the block
  localparam int READ_LAG = LAT_ALIGN_DATA - 2;
  localparam int READ_DELAY = READ_LAG - LAT_BPS - 1;
  localparam int SELECT_DELAY = READ_DELAY + 1;

  // a word is read at most READ_LAG + MAX_SKEW_WORDS clocks after its write, and the banks hold one word more
  localparam int NUM_BANKS = 2;
  localparam int BANK_DEPTH = 2 ** $clog2((READ_LAG + MAX_SKEW_WORDS + 2) / NUM_BANKS);
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int WORD_INDEX_W = BANK_ADDR_W + 1;

  typedef struct packed {
    logic valid;
    logic pilot;
    logic [TAG_W-1:0] tag;
    sym_t [NUM_POL-1:0] symbol;
  } lane_entry_t;

  typedef lane_entry_t [NUM_LANES-1:0] word_entry_t;

  // write side, one word per clock alternating between the banks
  logic [WORD_INDEX_W-1:0] write_index;
  word_entry_t write_word;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      write_word[lane].valid = in_valid[lane];
      write_word[lane].pilot = in_pilot[lane];
      write_word[lane].tag   = in_tag[lane];
      for (int pol = 0; pol < NUM_POL; pol++) begin
        write_word[lane].symbol[pol] = in_data[pol][lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
    end else begin
      write_index <= write_index + 1'b1;
    end
  end

  // map delay
  logic [NUM_LANES-1:0] lane_older;
  logic [READ_DELAY-1:0][WORD_SKEW_W-1:0] read_back_pipe;
  logic [SELECT_DELAY-1:0][NUM_LANES-1:0] held_pipe;
  logic [SELECT_DELAY-1:0][NUM_LANES-1:0] older_pipe;
  logic [SELECT_DELAY-1:0][NUM_LANES-1:0][LANE_W-1:0] source_pipe;
  logic [SELECT_DELAY-1:0][NUM_LANES-1:0] allowed_pipe;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_older[lane] = map_back[lane] != BACK_W'(map_read_back);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_back_pipe <= '0;
      held_pipe <= '0;
      older_pipe <= '0;
      source_pipe <= '0;
      allowed_pipe <= '0;
    end else begin
      read_back_pipe <= {read_back_pipe[READ_DELAY-2:0], map_read_back};
      held_pipe <= {held_pipe[SELECT_DELAY-2:0], map_held};
      older_pipe <= {older_pipe[SELECT_DELAY-2:0], lane_older};
      source_pipe <= {source_pipe[SELECT_DELAY-2:0], map_source};
      allowed_pipe <= {allowed_pipe[SELECT_DELAY-2:0], map_allowed};
    end
  end

  // read the newest source word and the one before it, which always sit in opposite banks
  logic [WORD_INDEX_W-1:0] newest_index;
  logic newest_bank;
  word_entry_t [NUM_BANKS-1:0] read_word;

  assign newest_index = write_index - WORD_INDEX_W'(READ_LAG) - WORD_INDEX_W'(read_back_pipe[READ_DELAY-1]);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [BANK_ADDR_W-1:0] read_address;

    // the older word lies one address lower only when it is odd and the newest is even
    assign read_address = newest_index[WORD_INDEX_W-1:1] - BANK_ADDR_W'(bank[0] && !newest_index[0]);

    mh_ram_1r1w #(
        .WIDTH($bits(word_entry_t)),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk          (clk),
        .write_enable (write_index[0] == bank[0]),
        .write_address(write_index[WORD_INDEX_W-1:1]),
        .write_data   (write_word),
        .read_enable  (1'b1),
        .read_address (read_address),
        .read_data    (read_word[bank])
    );
  end

  always_ff @(posedge clk) begin
    newest_bank <= newest_index[0];
  end

  // lane select
  word_entry_t newest_word;
  word_entry_t older_word;
  word_entry_t held_word;
  lane_entry_t [NUM_LANES-1:0] lane_entry;

  assign newest_word = read_word[newest_bank];
  assign older_word  = read_word[~newest_bank];

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (held_pipe[SELECT_DELAY-1][lane]) begin
        lane_entry[lane] = held_word[source_pipe[SELECT_DELAY-1][lane]];
      end else if (older_pipe[SELECT_DELAY-1][lane]) begin
        lane_entry[lane] = older_word[source_pipe[SELECT_DELAY-1][lane]];
      end else begin
        lane_entry[lane] = newest_word[source_pipe[SELECT_DELAY-1][lane]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
      out_pilot <= '0;
      out_tag   <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        out_valid[lane] <= lane_entry[lane].valid && allowed_pipe[SELECT_DELAY-1][lane];
        out_pilot[lane] <= lane_entry[lane].pilot && allowed_pipe[SELECT_DELAY-1][lane];
        out_tag[lane]   <= lane_entry[lane].tag;
      end
    end
  end

  // the allowed pipe qualifies every lane, so the words and symbols need no reset
  always_ff @(posedge clk) begin
    held_word <= newest_word;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        out_data[pol][lane] <= lane_entry[lane].symbol[pol];
      end
    end
  end

endmodule
