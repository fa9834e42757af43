// Gather request issue

module gna_sched_issue
  import gna_pkg::*;
#(
    parameter int unsigned RecSlots = 4,
    parameter int unsigned EdgeIndexWidth = 5,
    parameter int unsigned StoreWidth = VertexWidth + 8 + BitmapWidth,
    parameter int unsigned RequestDepth = 4,
    localparam int unsigned RecSlotWidth = $clog2(RecSlots),
    localparam int unsigned StoreAddrWidth = RecSlotWidth + EdgeIndexWidth,
    localparam int unsigned ChunkIndexWidth = $clog2(MaxChunks),
    localparam int unsigned RequestCountWidth = $clog2(RequestDepth + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    // Pass settings
    input  bitmap_t                        row_mask_i,
    // Opened unit at the head of the queue
    input  logic                           unit_valid_i,
    input  logic    [    RecSlotWidth-1:0] unit_rec_slot_i,
    input  logic    [    SegmentWidth-1:0] unit_segment_i,
    input  logic    [       CoreWidth-1:0] unit_core_i,
    input  logic    [    AccSlotWidth-1:0] unit_slot_i,
    input  logic                           unit_split_i,
    input  logic    [ ChunkIndexWidth-1:0] unit_chunk_i,
    input  logic                           unit_last_i,
    input  vertex_t                        unit_vertex_i,
    input  logic    [     DegreeWidth-1:0] unit_degree_i,
    input  logic                           unit_self_i,
    input  logic    [BlocksPerSegment-1:0] unit_self_blocks_i,
    input  coef_t                          unit_self_coef_i,
    output logic                           unit_pop_o,
    // Record slot release
    output logic                           release_o,
    output logic    [    RecSlotWidth-1:0] release_slot_o,
    // Edge store read port
    output logic                           store_re_o,
    output logic    [  StoreAddrWidth-1:0] store_raddr_o,
    input  logic    [      StoreWidth-1:0] store_rdata_i,
    // Gather requests
    output logic                           greq_valid_o,
    input  logic                           greq_ready_i,
    output logic    [       CoreWidth-1:0] greq_core_o,
    output logic    [    AccSlotWidth-1:0] greq_slot_o,
    output vertex_t                        greq_source_o,
    output logic    [    SegmentWidth-1:0] greq_segment_o,
    output logic    [BlocksPerSegment-1:0] greq_mask_o,
    output coef_t                          greq_coef_o,
    output logic                           pending_o
);

  localparam int unsigned RequestWidth =
      CoreWidth + AccSlotWidth + VertexWidth + SegmentWidth + BlocksPerSegment + CoefWidth;

  // Position inside the head unit
  logic started_q;
  logic self_done_q;
  logic [DegreeWidth-1:0] index_q;
  logic [DegreeWidth-1:0] index;
  logic [DegreeWidth-1:0] next_index;
  logic [DegreeWidth-1:0] step;
  logic [DegreeWidth-1:0] degree;
  logic self_item;
  logic edge_item;
  logic unit_end;
  logic credit;
  logic issue;

  // Read stage
  logic r_valid_q;
  logic r_request_q;
  logic r_self_q;
  logic r_release_q;
  logic [RecSlotWidth-1:0] r_rec_slot_q;
  logic [SegmentWidth-1:0] r_segment_q;
  logic [CoreWidth-1:0] r_core_q;
  logic [AccSlotWidth-1:0] r_slot_q;
  vertex_t r_vertex_q;
  logic [BlocksPerSegment-1:0] r_self_blocks_q;
  coef_t r_self_coef_q;
  logic [BlocksPerSegment-1:0] blocks;

  vertex_t source;
  bitmap_t bitmap;
  coef_t coef;
  logic [BlocksPerSegment-1:0] mask;
  logic push;

  // Request queue
  logic [RequestWidth-1:0] request_wdata;
  logic [RequestWidth-1:0] request_rdata;
  // Space is checked against the count, so the full flag stays open
  /* verilator lint_off UNUSEDSIGNAL */
  logic request_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic request_empty;
  logic request_pop;
  logic [RequestCountWidth-1:0] request_count;

  // Choose the next item of the head unit, self row first
  assign degree = unit_degree_i;
  assign step = unit_split_i ? DegreeWidth'(MaxChunks) : DegreeWidth'(1);
  assign index = started_q ? index_q : (unit_split_i ? DegreeWidth'(unit_chunk_i) : '0);
  assign next_index = index + step;
  assign self_item = unit_self_i && !self_done_q;
  assign edge_item = !self_item && (index < degree);
  assign unit_end = self_item ? (index >= degree) : (next_index >= degree);

  // Keep one queue entry for every item in flight
  assign credit = (32'(request_count) + 32'(r_valid_q)) < RequestDepth;
  assign issue = unit_valid_i && credit;
  assign unit_pop_o = issue && unit_end;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      started_q <= 1'b0;
      self_done_q <= 1'b0;
      index_q <= '0;
    end else if (issue) begin
      if (unit_end) begin
        started_q <= 1'b0;
        self_done_q <= 1'b0;
        index_q <= '0;
      end else begin
        started_q <= 1'b1;
        self_done_q <= 1'b1;
        index_q <= self_item ? index : next_index;
      end
    end
  end

  assign store_re_o = issue && edge_item;
  assign store_raddr_o = {unit_rec_slot_i, index[EdgeIndexWidth-1:0]};

  // Pass an empty unit as a bubble to release its record slot
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      r_valid_q   <= 1'b0;
      r_request_q <= 1'b0;
      r_release_q <= 1'b0;
    end else begin
      r_valid_q   <= issue;
      r_request_q <= issue && (self_item || edge_item);
      r_release_q <= issue && unit_end && unit_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      r_self_q <= self_item;
      r_rec_slot_q <= unit_rec_slot_i;
      r_segment_q <= unit_segment_i;
      r_core_q <= unit_core_i;
      r_slot_q <= unit_slot_i;
      r_vertex_q <= unit_vertex_i;
      r_self_blocks_q <= unit_self_blocks_i;
      r_self_coef_q <= unit_self_coef_i;
    end
  end

  // Mask of the blocks to fetch
  assign source = r_self_q ? r_vertex_q : store_rdata_i[StoreWidth-1-:VertexWidth];
  assign bitmap = store_rdata_i[BitmapWidth-1:0];
  assign coef = r_self_q ? r_self_coef_q
                         : coef_t'({{(CoefWidth - 15) {store_rdata_i[BitmapWidth+7]}},
                                    store_rdata_i[BitmapWidth+:8], 7'd0});
  assign blocks = r_self_q ? r_self_blocks_q
                           : bitmap[BlocksPerSegment*r_segment_q+:BlocksPerSegment];
  assign mask = blocks & row_mask_i[BlocksPerSegment*r_segment_q+:BlocksPerSegment];
  assign push = r_valid_q && r_request_q && (mask != '0);

  assign release_o = r_valid_q && r_release_q;
  assign release_slot_o = r_rec_slot_q;

  assign request_wdata = {r_core_q, r_slot_q, source, r_segment_q, mask, coef};
  assign request_pop = greq_valid_o && greq_ready_i;

  gna_fifo #(
      .Width(RequestWidth),
      .Depth(RequestDepth)
  ) u_request_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push),
      .wdata_i(request_wdata),
      .full_o (request_full),
      .pop_i  (request_pop),
      .rdata_o(request_rdata),
      .empty_o(request_empty),
      .count_o(request_count)
  );

  assign greq_valid_o = !request_empty && !flush_i;
  assign {greq_core_o, greq_slot_o, greq_source_o, greq_segment_o, greq_mask_o, greq_coef_o} =
      request_rdata;
  assign pending_o = r_valid_q || !request_empty || started_q;

endmodule
