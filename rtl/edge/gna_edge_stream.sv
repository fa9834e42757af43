// Beat ring of one edge-list array

module gna_edge_stream
  import gna_pkg::*;
#(
    parameter  int unsigned Depth         = 64,
    parameter  int unsigned MaxAge        = 24,
    localparam int unsigned SlotWidth     = $clog2(Depth),
    localparam int unsigned BeatAddrWidth = AddrWidth - 6
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    // Allocation in item order
    input  logic                      use_i,
    input  logic  [BeatAddrWidth-1:0] beat_i,
    output logic                      ready_o,
    output logic  [    SlotWidth-1:0] slot_o,
    input  logic                      fire_i,
    // Read requests
    output logic                      req_valid_o,
    input  logic                      req_ready_i,
    output addr_t                     req_addr_o,
    output logic  [ReqBeatsWidth-1:0] req_beats_m1_o,
    output logic  [    SlotWidth-1:0] req_slot_o,
    // Read responses
    input  logic                      rsp_valid_i,
    input  logic  [    SlotWidth-1:0] rsp_slot_i,
    input  beat_t                     rsp_data_i,
    output logic                      rsp_expected_o,
    // Consumer
    input  logic  [    SlotWidth-1:0] query_slot_i,
    output logic                      query_filled_o,
    input  logic                      read_i,
    input  logic  [    SlotWidth-1:0] read_slot_i,
    output beat_t                     read_data_o,
    output logic                      busy_o
);

  localparam int unsigned PtrWidth = SlotWidth + 1;
  localparam int unsigned LengthWidth = ReqBeatsWidth + 1;
  localparam int unsigned RequestWidth = BeatAddrWidth + ReqBeatsWidth + SlotWidth;
  localparam int unsigned RequestDepth = 4;
  localparam int unsigned AgeWidth = $clog2(MaxAge + 1);

  logic [PtrWidth-1:0] alloc_ptr_q;
  logic [PtrWidth-1:0] release_ptr_q;
  logic [PtrWidth-1:0] used;
  logic room;
  logic release_slot;
  logic [Depth-1:0] filled;

  logic last_valid_q;
  logic [BeatAddrWidth-1:0] last_beat_q;
  logic [BeatAddrWidth-1:0] next_beat_q;
  logic [SlotWidth-1:0] last_slot_q;
  logic pending_q;
  logic [BeatAddrWidth-1:0] pending_beat_q;
  logic [SlotWidth-1:0] pending_slot_q;
  logic [LengthWidth-1:0] pending_length_q;
  logic [AgeWidth-1:0] pending_age_q;
  logic pending_done;

  logic same;
  logic extend;
  logic allocate;
  logic push;
  logic [RequestWidth-1:0] push_data;
  logic [RequestWidth-1:0] pop_data;
  logic fifo_full;
  logic fifo_empty;
  logic [2:0] unused_count;

  assign used = alloc_ptr_q - release_ptr_q;
  assign room = (used != PtrWidth'(Depth));

  // Reuse the last beat or extend the open burst
  assign same = last_valid_q && (beat_i == last_beat_q);
  assign extend = pending_q && (beat_i == next_beat_q) && !pending_done;
  assign ready_o = !use_i || same || (room && (extend || !pending_q || !fifo_full));
  assign slot_o = same ? last_slot_q : alloc_ptr_q[SlotWidth-1:0];
  assign allocate = fire_i && use_i && !same;

  // Send the open burst when it cannot grow, has waited long enough or the allocator pauses
  assign pending_done = (pending_length_q == LengthWidth'(MaxReqBeats)) ||
      (pending_age_q == AgeWidth'(MaxAge));
  assign push = pending_q && !fifo_full && ((allocate && !extend) || !fire_i || pending_done);
  assign push_data = {pending_beat_q, ReqBeatsWidth'(pending_length_q - 1'b1), pending_slot_q};

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      alloc_ptr_q      <= '0;
      last_valid_q     <= 1'b0;
      pending_q        <= 1'b0;
      pending_length_q <= '0;
      pending_age_q    <= '0;
    end else begin
      if (allocate) begin
        alloc_ptr_q  <= alloc_ptr_q + 1'b1;
        last_valid_q <= 1'b1;
      end
      if (allocate && extend) begin
        pending_length_q <= pending_length_q + 1'b1;
      end else if (allocate) begin
        pending_q        <= 1'b1;
        pending_length_q <= LengthWidth'(1);
      end else if (push) begin
        pending_q <= 1'b0;
      end
      if (allocate && !extend) begin
        pending_age_q <= '0;
      end else if (pending_q && !pending_done) begin
        pending_age_q <= pending_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate) begin
      last_beat_q <= beat_i;
      next_beat_q <= beat_i + 1'b1;
      last_slot_q <= alloc_ptr_q[SlotWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate && !extend) begin
      pending_beat_q <= beat_i;
      pending_slot_q <= alloc_ptr_q[SlotWidth-1:0];
    end
  end

  gna_fifo #(
      .Width(RequestWidth),
      .Depth(RequestDepth)
  ) u_request_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(clear_i),
      .push_i (push),
      .wdata_i(push_data),
      .full_o (fifo_full),
      .pop_i  (req_ready_i && !fifo_empty),
      .rdata_o(pop_data),
      .empty_o(fifo_empty),
      .count_o(unused_count)
  );

  assign req_valid_o = !fifo_empty;
  assign req_addr_o = {pop_data[RequestWidth-1-:BeatAddrWidth], 6'd0};
  assign req_beats_m1_o = pop_data[SlotWidth+:ReqBeatsWidth];
  assign req_slot_o = pop_data[SlotWidth-1:0];

  // Free every slot before the one being read
  assign release_slot = read_i && (read_slot_i != release_ptr_q[SlotWidth-1:0]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      release_ptr_q <= '0;
    end else if (release_slot) begin
      release_ptr_q <= release_ptr_q + 1'b1;
    end
  end

  // Track filled slots, emptying each as it is freed
  gna_edge_slots #(
      .Depth(Depth)
  ) u_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .head_ptr_i    (release_ptr_q),
      .tail_ptr_i    (alloc_ptr_q),
      .release_i     (release_slot),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_slot_i    (rsp_slot_i),
      .rsp_expected_o(rsp_expected_o),
      .filled_o      (filled)
  );

  gna_ram_1r1w #(
      .Depth(Depth),
      .Width(BeatWidth)
  ) u_beats (
      .clk_i  (clk_i),
      .we_i   (rsp_valid_i),
      .waddr_i(rsp_slot_i),
      .wdata_i(rsp_data_i),
      .re_i   (read_i),
      .raddr_i(read_slot_i),
      .rdata_o(read_data_o)
  );

  assign query_filled_o = filled[query_slot_i];
  assign busy_o = pending_q || !fifo_empty;

endmodule
