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
    input  logic  [  WrMarkWidth-1:0] data_mark_i,
    output logic                      piece_valid_o,
    output logic  [    LineWidth-1:0] piece_line_o,
    output logic  [ReqBeatsWidth-1:0] piece_beats_m1_o,
    output logic                      piece_first_o,
    output logic                      piece_last_o,
    input  logic                      piece_grant_i,
    input  logic                      read_i,
    output beat_t                     read_data_o,
    output strb_t                     read_strb_o,
    output logic  [  WrMarkWidth-1:0] read_mark_o,
    output logic                      idle_o
);

  localparam int unsigned EntryWidth = LineWidth + ReqBeatsWidth;

  typedef struct packed {
    logic [LineWidth-1:0]     line;
    logic [ReqBeatsWidth-1:0] beats_m1;
  } entry_t;

  entry_t push_entry;
  entry_t head;
  logic unused_req_full;
  logic req_empty;
  logic req_push;
  logic stopped_q;
  logic discard;
  logic req_room_q;
  logic data_room_q;
  logic [ReqCountWidth-1:0] req_count;
  logic [ReqCountWidth-1:0] req_count_next;
  logic [PtrWidth-1:0] write_ptr_next;
  logic [PtrWidth-1:0] read_ptr_next;
  logic pop;
  logic second_q;
  logic [ReqCountWidth-1:0] complete_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] issue_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic data_write;
  logic [BeatIndexWidth-1:0] unused_piece_start;
  logic [$clog2(BeatBytes)-1:0] unused_offset;

  // Drop requests and beats in the cycle after a stop as well, since the
  // readies below come from registers and see the stop a cycle late
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else begin
      stopped_q <= drop_i;
    end
  end

  assign discard = drop_i || stopped_q;

  // Queue requests, or accept and drop them while the client is stopped
  assign req_ready_o = rst_ni && (stopped_q || req_room_q);
  assign req_push = req_valid_i && req_ready_o && !discard;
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
      .full_o (unused_req_full),
      .pop_i  (pop),
      .rdata_o(head),
      .empty_o(req_empty),
      .count_o(req_count)
  );

  // Register the request room for the next cycle. The stop arrives late, so
  // it only picks between the room after a flush and the room without one.
  assign req_count_next = req_count + ReqCountWidth'(req_valid_i && req_ready_o && !stopped_q)
      - ReqCountWidth'(pop);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_room_q <= 1'b1;
    end else begin
      req_room_q <= drop_i || (req_count_next != ReqCountWidth'(ReqDepth));
    end
  end

  // Buffer data beats, or accept and drop them while stopped
  assign data_ready_o = rst_ni && (stopped_q || data_room_q);
  assign data_write   = data_valid_i && data_ready_o && !discard;

  gna_ram_1r1w #(
      .Depth(Depth),
      .Width(BeatWidth + BeatBytes + WrMarkWidth)
  ) u_data (
      .clk_i  (clk_i),
      .we_i   (data_write),
      .waddr_i(write_ptr_q[PtrWidth-2:0]),
      .wdata_i({data_i, strb_i, data_mark_i}),
      .re_i   (read_i),
      .raddr_i(read_ptr_q[PtrWidth-2:0]),
      .rdata_o({read_data_o, read_strb_o, read_mark_o})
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
  assign write_ptr_next = write_ptr_q + PtrWidth'(data_valid_i && data_ready_o && !stopped_q);
  assign read_ptr_next  = read_ptr_q + PtrWidth'(read_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      issue_ptr_q <= '0;
      read_ptr_q  <= '0;
      data_room_q <= 1'b1;
    end else begin
      write_ptr_q <= drop_i ? issue_ptr_q : write_ptr_next;
      read_ptr_q <= read_ptr_next;
      data_room_q <= drop_i ? ((issue_ptr_q - read_ptr_next) != PtrWidth'(Depth))
          : ((write_ptr_next - read_ptr_next) != PtrWidth'(Depth));
      if (piece_grant_i) begin
        issue_ptr_q <= issue_ptr_q + PtrWidth'(piece_beats_m1_o) + 1'b1;
      end
    end
  end

  assign idle_o = req_empty && (write_ptr_q == read_ptr_q);

endmodule
