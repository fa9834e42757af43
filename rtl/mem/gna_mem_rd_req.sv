// Read request queue of one client

module gna_mem_rd_req
  import gna_pkg::*;
#(
    parameter int unsigned Depth = 2,
    localparam int unsigned LineWidth = AddrWidth - $clog2(BeatBytes)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           req_valid_i,
    output logic                           req_ready_o,
    input  addr_t                          req_addr_i,
    input  logic      [ ReqBeatsWidth-1:0] req_beats_m1_i,
    input  read_tag_t                      req_tag_i,
    output logic                           piece_valid_o,
    output logic      [     LineWidth-1:0] piece_line_o,
    output logic      [ ReqBeatsWidth-1:0] piece_beats_m1_o,
    output logic      [BeatIndexWidth-1:0] piece_start_o,
    output read_tag_t                      piece_tag_o,
    input  logic                           piece_grant_i,
    output logic                           empty_o
);

  localparam int unsigned EntryWidth = LineWidth + ReqBeatsWidth + ReadTagWidth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef struct packed {
    logic [LineWidth-1:0]     line;
    logic [ReqBeatsWidth-1:0] beats_m1;
    read_tag_t                tag;
  } entry_t;

  entry_t push_entry;
  entry_t head;
  logic full;
  logic pop;
  logic piece_last;
  logic second_q;
  logic [CountWidth-1:0] unused_count;
  logic [$clog2(BeatBytes)-1:0] unused_offset;

  assign req_ready_o = rst_ni && !full;
  assign {push_entry.line, unused_offset} = req_addr_i;
  assign push_entry.beats_m1 = req_beats_m1_i;
  assign push_entry.tag = req_tag_i;

  gna_fifo #(
      .Width(EntryWidth),
      .Depth(Depth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (req_valid_i && req_ready_o),
      .wdata_i(push_entry),
      .full_o (full),
      .pop_i  (pop),
      .rdata_o(head),
      .empty_o(empty_o),
      .count_o(unused_count)
  );

  gna_mem_split u_split (
      .line_i          (head.line),
      .beats_m1_i      (head.beats_m1),
      .second_i        (second_q),
      .piece_line_o    (piece_line_o),
      .piece_beats_m1_o(piece_beats_m1_o),
      .piece_start_o   (piece_start_o),
      .piece_last_o    (piece_last)
  );

  assign piece_valid_o = !empty_o;
  assign piece_tag_o = head.tag;
  assign pop = piece_grant_i && piece_last;

  // Track the second piece of a split request
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      second_q <= 1'b0;
    end else if (piece_grant_i) begin
      second_q <= !piece_last;
    end
  end

endmodule
