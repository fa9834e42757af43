// Write burst buffer of one client

module gna_mem_wr_buf
  import gna_pkg::*;
#(
    parameter int unsigned Depth = 32,
    parameter int unsigned ReqDepth = 4,
    localparam int unsigned LineWidth = AddrWidth - $clog2(BeatBytes),
    localparam int unsigned PtrWidth = $clog2(Depth) + 1,
    localparam int unsigned ReqCountWidth = $clog2(ReqDepth + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      drop_i,
    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  addr_t                     req_addr_i,
    input  logic  [ReqBeatsWidth-1:0] req_beats_m1_i,
    input  logic                      data_valid_i,
    output logic                      data_ready_o,
    input  beat_t                     data_i,
    input  strb_t                     strb_i,
    input  logic                      data_last_i,
    output logic                      piece_valid_o,
    output logic  [    LineWidth-1:0] piece_line_o,
    output logic  [ReqBeatsWidth-1:0] piece_beats_m1_o,
    output logic                      piece_first_o,
    output logic                      piece_last_o,
    input  logic                      piece_grant_i,
    input  logic                      read_i,
    output beat_t                     read_data_o,
    output strb_t                     read_strb_o,
    output logic                      idle_o
);

  localparam int unsigned EntryWidth = LineWidth + ReqBeatsWidth;

  typedef struct packed {
    logic [LineWidth-1:0]     line;
    logic [ReqBeatsWidth-1:0] beats_m1;
  } entry_t;

  entry_t push_entry;
  entry_t head;
  logic req_full;
  logic req_empty;
  logic req_push;
  logic pop;
  logic second_q;
  logic [ReqCountWidth-1:0] complete_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] issue_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] used;
  logic data_write;
  logic [BeatIndexWidth-1:0] unused_piece_start;
  logic [ReqCountWidth-1:0] unused_req_count;
  logic [$clog2(BeatBytes)-1:0] unused_offset;

  // Queue requests, or accept and drop them while the client is stopped
  assign req_ready_o = rst_ni && (drop_i || !req_full);
  assign req_push = req_valid_i && req_ready_o && !drop_i;
  assign {push_entry.line, unused_offset} = req_addr_i;
  assign push_entry.beats_m1 = req_beats_m1_i;

  gna_fifo #(
      .Width(EntryWidth),
      .Depth(ReqDepth)
  ) u_req (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(drop_i),
      .push_i (req_push),
      .wdata_i(push_entry),
      .full_o (req_full),
      .pop_i  (pop),
      .rdata_o(head),
      .empty_o(req_empty),
      .count_o(unused_req_count)
  );

  // Buffer data beats, or accept and drop them while stopped
  assign used = write_ptr_q - read_ptr_q;
  assign data_ready_o = rst_ni && (drop_i || (used != PtrWidth'(Depth)));
  assign data_write = data_valid_i && data_ready_o && !drop_i;

  gna_ram_1r1w #(
      .Depth(Depth),
      .Width(BeatWidth + BeatBytes)
  ) u_data (
      .clk_i  (clk_i),
      .we_i   (data_write),
      .waddr_i(write_ptr_q[PtrWidth-2:0]),
      .wdata_i({data_i, strb_i}),
      .re_i   (read_i),
      .raddr_i(read_ptr_q[PtrWidth-2:0]),
      .rdata_o({read_data_o, read_strb_o})
  );

  // Split the head burst at the page boundary
  gna_mem_split u_split (
      .line_i          (head.line),
      .beats_m1_i      (head.beats_m1),
      .second_i        (second_q),
      .piece_line_o    (piece_line_o),
      .piece_beats_m1_o(piece_beats_m1_o),
      .piece_start_o   (unused_piece_start),
      .piece_last_o    (piece_last_o)
  );

  assign piece_valid_o = !req_empty && (complete_q != '0);
  assign piece_first_o = !second_q;
  assign pop = piece_grant_i && piece_last_o;

  // Count bursts whose every beat is buffered
  always_ff @(posedge clk_i) begin
    if (!rst_ni || drop_i) begin
      complete_q <= '0;
      second_q   <= 1'b0;
    end else begin
      if (data_write && data_last_i && !pop) begin
        complete_q <= complete_q + 1'b1;
      end else if (pop && !(data_write && data_last_i)) begin
        complete_q <= complete_q - 1'b1;
      end
      if (piece_grant_i) begin
        second_q <= !piece_last_o;
      end
    end
  end

  // Move the pointers; a drop rewinds the write pointer to the issued data
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      issue_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (drop_i) begin
        write_ptr_q <= issue_ptr_q;
      end else if (data_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (piece_grant_i) begin
        issue_ptr_q <= issue_ptr_q + PtrWidth'(piece_beats_m1_o) + 1'b1;
      end
      if (read_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  assign idle_o = req_empty && (write_ptr_q == read_ptr_q);

endmodule
