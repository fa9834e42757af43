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
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 flush_i,
    // Pass settings
    input  bitmap_t                                              row_mask_i,
    // Opened unit at the head of each core's queue
    input  logic    [        NumCores-1:0]                       unit_valid_i,
    input  logic    [        NumCores-1:0][    RecSlotWidth-1:0] unit_rec_slot_i,
    input  logic    [        NumCores-1:0][    SegmentWidth-1:0] unit_segment_i,
    input  logic    [        NumCores-1:0][    AccSlotWidth-1:0] unit_slot_i,
    input  logic    [        NumCores-1:0]                       unit_split_i,
    input  logic    [        NumCores-1:0][ ChunkIndexWidth-1:0] unit_chunk_i,
    input  vertex_t [        NumCores-1:0]                       unit_vertex_i,
    input  logic    [        NumCores-1:0][     DegreeWidth-1:0] unit_degree_i,
    input  logic    [        NumCores-1:0]                       unit_self_i,
    input  logic    [        NumCores-1:0][BlocksPerSegment-1:0] unit_self_blocks_i,
    input  coef_t   [        NumCores-1:0]                       unit_self_coef_i,
    output logic    [        NumCores-1:0]                       unit_pop_o,
    // Units entering the queues, counted per record slot
    input  logic                                                 unit_push_i,
    input  logic    [    RecSlotWidth-1:0]                       unit_push_rec_slot_i,
    input  logic                                                 unit_push_last_i,
    // Record slot release
    output logic                                                 release_o,
    output logic    [    RecSlotWidth-1:0]                       release_slot_o,
    // Edge store read port
    output logic                                                 store_re_o,
    output logic    [  StoreAddrWidth-1:0]                       store_raddr_o,
    input  logic    [      StoreWidth-1:0]                       store_rdata_i,
    // Gather requests
    output logic                                                 greq_valid_o,
    input  logic                                                 greq_ready_i,
    output logic    [       CoreWidth-1:0]                       greq_core_o,
    output logic    [    AccSlotWidth-1:0]                       greq_slot_o,
    output vertex_t                                              greq_source_o,
    output logic    [    SegmentWidth-1:0]                       greq_segment_o,
    output logic    [BlocksPerSegment-1:0]                       greq_mask_o,
    output coef_t                                                greq_coef_o,
    output logic                                                 pending_o
);

  localparam int unsigned RequestWidth =
      CoreWidth + AccSlotWidth + VertexWidth + SegmentWidth + BlocksPerSegment + CoefWidth;
  localparam int unsigned UnitCountWidth = $clog2(NumCores * AccSlots + 1);
  localparam int unsigned BacklogWidth = 8;
  localparam int unsigned BacklogLimit = 16;

  // Position inside each core's head unit
  logic [NumCores-1:0] started_q;
  logic [NumCores-1:0] self_done_q;
  logic [NumCores-1:0][DegreeWidth-1:0] index_q;
  logic [NumCores-1:0][DegreeWidth-1:0] index;
  logic [NumCores-1:0][DegreeWidth-1:0] next_index;
  logic [NumCores-1:0] self_item;
  logic [NumCores-1:0] edge_item;
  logic [NumCores-1:0] unit_end;

  // Core choice
  logic [NumCores-1:0][BacklogWidth-1:0] backlog_q;
  logic [NumCores-1:0] behind_q;
  logic [NumCores-1:0] eligible;
  logic [CoreWidth-1:0] turn_q;
  logic [CoreWidth-1:0] pick;
  logic pick_valid;
  logic credit;
  logic issue;

  // Units of each record slot still issuing
  logic [RecSlots-1:0][UnitCountWidth-1:0] units_q;
  logic [RecSlots-1:0] sealed_q;
  logic release_q;
  logic [RecSlotWidth-1:0] release_slot_q;
  logic end_event;
  logic [RecSlotWidth-1:0] end_slot;

  // Read stage
  logic r_valid_q;
  logic r_request_q;
  logic r_self_q;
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

  // Find the next item of every head unit, self row first
  for (genvar c = 0; c < NumCores; c++) begin : g_walk
    logic [DegreeWidth-1:0] step;
    assign step = unit_split_i[c] ? DegreeWidth'(MaxChunks) : DegreeWidth'(1);
    assign index[c] = started_q[c] ? index_q[c]
                                   : (unit_split_i[c] ? DegreeWidth'(unit_chunk_i[c]) : '0);
    assign next_index[c] = index[c] + step;
    assign self_item[c] = unit_self_i[c] && !self_done_q[c];
    assign edge_item[c] = !self_item[c] && (index[c] < unit_degree_i[c]);
    assign unit_end[c] = self_item[c] ? (index[c] >= unit_degree_i[c])
                                      : (next_index[c] >= unit_degree_i[c]);
  end

  // Serve the cores in turn, so that consecutive requests go to different cores. A core that
  // still has more beats queued than its staging holds is passed over while another core has
  // work, because its request would block the gather port for every core.
  assign eligible = ((unit_valid_i & ~behind_q) != '0) ? (unit_valid_i & ~behind_q) : unit_valid_i;

  always_comb begin
    pick = turn_q;
    pick_valid = 1'b0;
    for (int i = NumCores; i >= 1; i--) begin
      logic [CoreWidth-1:0] candidate;
      candidate = turn_q + CoreWidth'(i);
      if (eligible[candidate]) begin
        pick = candidate;
        pick_valid = 1'b1;
      end
    end
  end

  // Estimate each core's queued beats, drained at one beat per cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      backlog_q <= '0;
      behind_q  <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        logic [BacklogWidth:0] next;
        next = (BacklogWidth + 1)'(backlog_q[c]) - (BacklogWidth + 1)'(backlog_q[c] != '0);
        if (push && (r_core_q == CoreWidth'(c))) begin
          next = next + (BacklogWidth + 1)'($countones(mask));
        end
        backlog_q[c] <= next[BacklogWidth] ? '1 : next[BacklogWidth-1:0];
        behind_q[c]  <= next >= (BacklogWidth + 1)'(BacklogLimit);
      end
    end
  end

  // Keep one queue entry for every item in flight
  assign credit = (32'(request_count) + 32'(r_valid_q)) < RequestDepth;
  assign issue  = pick_valid && credit;

  always_comb begin
    unit_pop_o = '0;
    unit_pop_o[pick] = issue && unit_end[pick];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      turn_q <= '0;
    end else if (issue) begin
      turn_q <= pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      started_q <= '0;
      self_done_q <= '0;
      index_q <= '0;
    end else if (issue) begin
      if (unit_end[pick]) begin
        started_q[pick] <= 1'b0;
        self_done_q[pick] <= 1'b0;
        index_q[pick] <= '0;
      end else begin
        started_q[pick] <= 1'b1;
        self_done_q[pick] <= 1'b1;
        index_q[pick] <= self_item[pick] ? index[pick] : next_index[pick];
      end
    end
  end

  assign store_re_o = issue && edge_item[pick];
  assign store_raddr_o = {unit_rec_slot_i[pick], index[pick][EdgeIndexWidth-1:0]};

  // Count the units of each record slot between queue entry and their last item. The record's
  // last unit seals the count, and the slot is released when the sealed count runs out, because
  // units of one record end out of order on different cores.
  assign end_event = issue && unit_end[pick];
  assign end_slot = unit_rec_slot_i[pick];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      units_q <= '0;
      sealed_q <= '0;
      release_q <= 1'b0;
      release_slot_q <= '0;
    end else begin
      for (int s = 0; s < RecSlots; s++) begin
        logic enter;
        logic leave;
        enter = unit_push_i && (unit_push_rec_slot_i == RecSlotWidth'(s));
        leave = end_event && (end_slot == RecSlotWidth'(s));
        units_q[s] <= units_q[s] + UnitCountWidth'(enter) - UnitCountWidth'(leave);
        if (enter && unit_push_last_i) begin
          sealed_q[s] <= 1'b1;
        end else if (leave && sealed_q[s] && (units_q[s] == UnitCountWidth'(1))) begin
          sealed_q[s] <= 1'b0;
        end
      end
      release_q <= end_event && sealed_q[end_slot] && (units_q[end_slot] == UnitCountWidth'(1));
      release_slot_q <= end_slot;
    end
  end

  // Register the chosen item beside the store read
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      r_valid_q   <= 1'b0;
      r_request_q <= 1'b0;
    end else begin
      r_valid_q   <= issue;
      r_request_q <= issue && (self_item[pick] || edge_item[pick]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      r_self_q <= self_item[pick];
      r_segment_q <= unit_segment_i[pick];
      r_core_q <= pick;
      r_slot_q <= unit_slot_i[pick];
      r_vertex_q <= unit_vertex_i[pick];
      r_self_blocks_q <= unit_self_blocks_i[pick];
      r_self_coef_q <= unit_self_coef_i[pick];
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

  assign release_o = release_q;
  assign release_slot_o = release_slot_q;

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
  assign pending_o = r_valid_q || !request_empty || (started_q != '0) || (sealed_q != '0)
      || release_q;

endmodule
