module mh_tb_cover_apb (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input logic       access_done,
    input logic       access_write,
    input logic       access_error,
    input logic       access_mapped,
    input logic       commit_write,
    input logic [7:0] frame_position
);

  typedef enum int {
    READ,
    WRITE,
    READ_UNMAPPED,
    WRITE_UNMAPPED,
    WRITE_READ_ONLY
  } access_e;

  typedef enum int {
    NOT_FIRST,
    FIRST_AFTER_PRESETN,
    FIRST_AFTER_RST_N
  } after_reset_e;

  covergroup cg_commit with function sample (logic [7:0] position);
    cp_position: coverpoint position {bins position[] = {[0 : 255]};}
  endgroup

  covergroup cg_access with function sample (access_e kind, after_reset_e after);
    cp_kind: coverpoint kind {
      bins read = {READ};
      bins write = {WRITE};
      bins read_unmapped = {READ_UNMAPPED};
      bins write_unmapped = {WRITE_UNMAPPED};
      bins write_read_only = {WRITE_READ_ONLY};
    }
    cp_after: coverpoint after {
      bins not_first = {NOT_FIRST};
      bins after_presetn = {FIRST_AFTER_PRESETN};
      bins after_rst_n = {FIRST_AFTER_RST_N};
    }
    x_kind_after: cross cp_kind, cp_after;
  endgroup

  cg_commit commit_cover = new;
  cg_access access_cover = new;

  logic presetn_last;
  logic rst_n_last;
  after_reset_e pending_after;

  always @(posedge clk) begin
    presetn_last <= presetn;
    rst_n_last   <= rst_n;

    if (presetn && !presetn_last) pending_after <= FIRST_AFTER_PRESETN;
    else if (rst_n && !rst_n_last) pending_after <= FIRST_AFTER_RST_N;
    else if (access_done) pending_after <= NOT_FIRST;

    if (access_done) begin
      access_e kind;
      if (!access_mapped) kind = access_write ? WRITE_UNMAPPED : READ_UNMAPPED;
      else if (access_error) kind = WRITE_READ_ONLY;
      else kind = access_write ? WRITE : READ;
      access_cover.sample(kind, pending_after);
      if (commit_write) commit_cover.sample(frame_position);
    end
  end

endmodule
