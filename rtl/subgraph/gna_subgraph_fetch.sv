// Subgraph neighbour fetch

module gna_subgraph_fetch
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
          gna_sg_ctrl_if.fetch ctrl,
          gna_sg_front_if.dst  front,
          gna_rd_if.client     rd,
          gna_sg_key_if.src    key
);

  localparam int unsigned Streams = 2;
  localparam int unsigned LineWidth = AddrWidth - $clog2(BeatBytes);
  localparam int unsigned SlotWidth = 5;
  localparam int unsigned SlotCount = 2 ** SlotWidth;
  localparam int unsigned EntryIndexWidth = $clog2(MaxFanout);
  localparam int unsigned RecordAddrWidth = SlotWidth + EntryIndexWidth;
  localparam int unsigned RecordDepth = SlotCount * MaxFanout;
  localparam int unsigned BurstBeatsWidth = 2;
  localparam int unsigned Blocks = 48;
  localparam int unsigned BlockWidth = $clog2(Blocks);
  localparam int unsigned BufferDepth = Blocks * (2 ** BurstBeatsWidth);
  localparam int unsigned BufferAddrWidth = BlockWidth + BurstBeatsWidth;
  localparam int unsigned KindWidth = 2;
  localparam int unsigned IndexOffsetWidth = $clog2(BeatWidth / 32);
  localparam int unsigned WeightOffsetWidth = $clog2(BeatWidth / 8);
  localparam int unsigned IndexInfoWidth = BurstBeatsWidth + IndexOffsetWidth;
  localparam int unsigned WeightInfoWidth = BurstBeatsWidth + WeightOffsetWidth;
  localparam int unsigned HalfWidth = 16;
  localparam int unsigned InDepth = 2;
  localparam int unsigned SideDepth = 16;
  localparam int unsigned RowDepth = 32;
  localparam int unsigned PendingWidth = 7;
  localparam int unsigned RecordCountWidth = SlotWidth + 1;

  localparam logic [KindWidth-1:0] KindSeed = 2'd0;
  localparam logic [KindWidth-1:0] KindRowPtr = 2'd1;
  localparam logic [KindWidth-1:0] KindEmpty = 2'd2;

  typedef struct packed {
    hop_t                     hop;
    logic [31:0]              vertex;
    logic [PositionWidth-1:0] position;
    logic [31:0]              rp_lo;
    logic [HalfWidth:0]       high_borrow;
    logic [HalfWidth:0]       high_clear;
    logic [HalfWidth:0]       low;
  } front_t;

  typedef struct packed {
    logic [KindWidth-1:0]     kind;
    hop_t                     hop;
    logic [31:0]              vertex;
    logic [31:0]              base;
    logic [31:0]              degree;
    logic [PositionWidth-1:0] position;
  } vertex_item_t;

  typedef struct packed {
    logic [KindWidth-1:0]     kind;
    hop_t                     hop;
    logic [31:0]              word;
    logic [PositionWidth-1:0] position;
  } side_t;

  typedef struct packed {
    logic [KindWidth-1:0]     kind;
    hop_t                     hop;
    logic [31:0]              word;
    logic [PositionWidth-1:0] position;
    logic [SlotWidth-1:0]     slot;
    logic [DegreeWidth-1:0]   count;
  } row_t;

  logic stop;

  // Intake
  front_t front_item;
  logic [3*HalfWidth+2:0] differences;
  logic [32:0] difference;
  front_t in_item;
  logic in_full;
  logic in_empty;
  logic in_pop;
  logic [$clog2(InDepth+1)-1:0] unused_in_count;
  vertex_item_t vertex_item;
  vertex_item_t vertex_q;
  logic vertex_valid_q;
  logic vertex_load;
  hop_t hop_q;
  logic hop_match;
  logic [DegreeWidth-1:0] sample_limit_q;
  logic [31:0] sample_seed_q;

  // Sampler and the frontier items beside it
  logic dispatch;
  logic vertex_valid;
  logic vertex_ready;
  logic item_valid;
  logic item_ready;
  logic item_head;
  logic item_last;
  vertex_t unused_item_vertex;
  logic [DegreeWidth-1:0] item_count;
  logic [31:0] item_position;
  logic sampler_busy;
  side_t side_push;
  side_t side_head;
  logic side_full;
  logic side_empty;
  logic side_pop;
  logic [$clog2(SideDepth+1)-1:0] unused_side_count;

  // Planner
  logic slot_free;
  logic slot_alloc;
  logic [SlotWidth-1:0] alloc_slot;
  logic [Streams-1:0] open;
  logic entry_we;
  logic [RecordAddrWidth-1:0] entry_addr;
  logic [31:0] entry_position;
  logic [IndexInfoWidth-1:0] index_info;
  logic [WeightInfoWidth-1:0] weight_info;
  logic [Streams-1:0] burst_valid;
  logic [Streams-1:0] burst_full;
  logic [Streams-1:0][LineWidth-1:0] burst_line;
  logic [Streams-1:0][BurstBeatsWidth-1:0] burst_beats_m1;
  logic [Streams-1:0][EntryIndexWidth-1:0] burst_first;
  logic [Streams-1:0][EntryIndexWidth-1:0] burst_last;
  logic [SlotWidth-1:0] burst_slot;
  hop_t burst_hop;
  logic row_push;
  logic row_full;
  row_t row_in;
  row_t row_head;
  logic row_empty;
  logic row_pop;
  logic [$clog2(RowDepth+1)-1:0] unused_row_count;
  logic plan_idle;

  // Reads and extraction
  logic [Streams-1:0] ready_valid;
  logic [Streams-1:0] ready_pop;
  logic [Streams-1:0][BlockWidth-1:0] ready_block;
  logic [Streams-1:0][SlotWidth-1:0] ready_slot;
  logic [Streams-1:0][EntryIndexWidth-1:0] ready_first;
  logic [Streams-1:0][EntryIndexWidth-1:0] ready_last;
  logic [Streams-1:0] done;
  logic [Streams-1:0][SlotWidth-1:0] done_slot;
  logic [Streams-1:0][BlockWidth-1:0] done_block;
  logic error;
  logic [SlotWidth-1:0] error_slot;
  logic issue_idle;
  logic index_buffer_req;
  logic weight_buffer_req;
  logic index_buffer_grant;
  logic weight_buffer_grant;
  logic [Streams-1:0][BufferAddrWidth-1:0] buffer_addr;
  logic buffer_priority_q;
  logic buffer_re;
  logic [BufferAddrWidth-1:0] buffer_raddr;
  beat_t buffer_rdata;
  logic [Streams-1:0] info_re;
  logic [Streams-1:0][RecordAddrWidth-1:0] info_addr;
  logic [IndexInfoWidth-1:0] index_info_rdata;
  logic [WeightInfoWidth-1:0] weight_info_rdata;
  logic [Streams-1:0] record_we;
  logic [Streams-1:0][RecordAddrWidth-1:0] record_addr;
  logic [31:0] index_wdata;
  logic [7:0] weight_wdata;
  logic [Streams-1:0] extract_idle;

  // Slots
  logic [RecordCountWidth-1:0] records_q;
  logic [PendingWidth-1:0] pending_q[SlotCount];
  logic [SlotCount-1:0] failed_q;
  logic [SlotCount-1:0] slot_ready;
  logic retired;

  // Retire
  logic read;
  logic [RecordAddrWidth-1:0] read_addr;
  logic [31:0] read_position;
  logic [31:0] read_index;
  logic [7:0] read_weight;
  logic retire_idle;
  logic unused_test_mode;
  logic [MaxHops-1:0][EdgeCountWidth-1:0] edge_capacity;

  assign stop = ctrl.stop;
  assign unused_test_mode = ctrl.test_mode;

  // Subtract the halves apart, with both upper differences, and pick one by the lower
  // borrow only after the queue. A 32-bit subtract as one ripple chain does not fit
  // behind the port's input delay.
  function automatic logic [3*HalfWidth+2:0] subtract_halves(input logic [31:0] a,
                                                             input logic [31:0] b);
    logic [HalfWidth:0] low;
    logic [HalfWidth:0] high_borrow;
    logic [HalfWidth:0] high_clear;
    low = {1'b0, a[HalfWidth-1:0]} - {1'b0, b[HalfWidth-1:0]};
    high_clear = {1'b0, a[31:HalfWidth]} - {1'b0, b[31:HalfWidth]};
    high_borrow = {1'b0, a[31:HalfWidth]} + {1'b1, ~b[31:HalfWidth]};
    return {high_borrow, high_clear, low};
  endfunction

  // Find the degree as each frontier item arrives
  assign differences = subtract_halves(front.rp_hi, front.rp_lo);

  assign front_item = '{
          hop: front.hop,
          vertex: front.vertex,
          position: front.position,
          rp_lo: front.rp_lo,
          high_borrow: differences[3*HalfWidth+2-:HalfWidth+1],
          high_clear: differences[2*HalfWidth+1-:HalfWidth+1],
          low: differences[HalfWidth:0]
      };

  assign front.ready = !in_full;

  gna_fifo #(
      .Width($bits(front_t)),
      .Depth(InDepth)
  ) u_in (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(stop),
      .push_i (front.valid && front.ready && !stop),
      .wdata_i(front_item),
      .full_o (in_full),
      .pop_i  (in_pop),
      .rdata_o(in_item),
      .empty_o(in_empty),
      .count_o(unused_in_count)
  );

  // Classify the next item
  assign difference = {
    in_item.low[HalfWidth] ? in_item.high_borrow : in_item.high_clear, in_item.low[HalfWidth-1:0]
  };

  always_comb begin
    vertex_item = '{
        kind: KindEmpty,
        hop: in_item.hop,
        vertex: in_item.vertex,
        base: in_item.rp_lo,
        degree: difference[31:0],
        position: in_item.rp_lo
    };
    if (in_item.hop == '0) begin
      vertex_item.kind = KindSeed;
      vertex_item.degree = '0;
      vertex_item.position = in_item.position;
    end else if (difference[32]) begin
      vertex_item.kind = KindRowPtr;
      vertex_item.degree = '0;
      vertex_item.position = in_item.vertex + 1'b1;
    end
  end

  // A stop flushes the queue and the stage, so the pop need not wait for it
  assign vertex_load = !vertex_valid_q || dispatch;
  assign in_pop = vertex_load && !in_empty;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      vertex_valid_q <= 1'b0;
    end else if (vertex_load) begin
      vertex_valid_q <= !in_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_pop) begin
      vertex_q <= vertex_item;
    end
  end

  // Change the sampler's limit and seed only while it holds no vertex
  assign hop_match = (vertex_q.hop == hop_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctrl.start) begin
      hop_q          <= '0;
      sample_limit_q <= DegreeWidth'(1);
      sample_seed_q  <= '0;
    end else if (vertex_valid_q && !hop_match && !sampler_busy && !stop) begin
      hop_q <= vertex_q.hop;
      for (int unsigned h = 1; h <= MaxHops; h++) begin
        if (vertex_q.hop == HopWidth'(h)) begin
          sample_limit_q <= DegreeWidth'(ctrl.cfg.hop[h-1].fanout);
          sample_seed_q  <= ctrl.cfg.hop[h-1].sample_seed;
        end
      end
    end
  end

  // Hold the vertex offered to the sampler through a stop, which clears the sampler anyway
  assign vertex_valid = vertex_valid_q && hop_match && !side_full;
  assign dispatch = vertex_valid && vertex_ready && !stop;

  gna_sampler u_sampler (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (stop),
      .sample_limit_i (sample_limit_q),
      .seed_i         (sample_seed_q),
      .vertex_valid_i (vertex_valid),
      .vertex_ready_o (vertex_ready),
      .vertex_i       (vertex_q.vertex),
      .vertex_base_i  (vertex_q.base),
      .vertex_degree_i(vertex_q.degree),
      .item_valid_o   (item_valid),
      .item_ready_i   (item_ready),
      .item_head_o    (item_head),
      .item_last_o    (item_last),
      .item_vertex_o  (unused_item_vertex),
      .item_count_o   (item_count),
      .item_position_o(item_position),
      .busy_o         (sampler_busy)
  );

  // Keep each frontier item until the planner takes its head
  assign side_push = '{
          kind: vertex_q.kind,
          hop: vertex_q.hop,
          word: vertex_q.vertex,
          position: vertex_q.position
      };

  gna_fifo #(
      .Width($bits(side_t)),
      .Depth(SideDepth)
  ) u_side (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(stop),
      .push_i (dispatch),
      .wdata_i(side_push),
      .full_o (side_full),
      .pop_i  (side_pop),
      .rdata_o(side_head),
      .empty_o(side_empty),
      .count_o(unused_side_count)
  );

  // Plan the lines of each vertex
  assign slot_free = (records_q != RecordCountWidth'(SlotCount));

  gna_subgraph_fetch_plan u_plan (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (stop),
      .col_idx_addr_i    (ctrl.cfg.col_idx_addr),
      .edge_weight_addr_i(ctrl.cfg.edge_weight_addr),
      .weights_i         (ctrl.cfg.edge_weight_en),
      .item_valid_i      (item_valid),
      .item_ready_o      (item_ready),
      .item_head_i       (item_head),
      .item_last_i       (item_last),
      .item_count_i      (item_count),
      .item_position_i   (item_position),
      .front_valid_i     (!side_empty),
      .front_pop_o       (side_pop),
      .front_kind_i      (side_head.kind),
      .front_hop_i       (side_head.hop),
      .front_word_i      (side_head.word),
      .front_position_i  (side_head.position),
      .slot_free_i       (slot_free),
      .slot_alloc_o      (slot_alloc),
      .slot_o            (alloc_slot),
      .open_o            (open),
      .entry_we_o        (entry_we),
      .entry_addr_o      (entry_addr),
      .entry_position_o  (entry_position),
      .index_info_o      (index_info),
      .weight_info_o     (weight_info),
      .burst_valid_o     (burst_valid),
      .burst_full_i      (burst_full),
      .burst_line_o      (burst_line),
      .burst_beats_m1_o  (burst_beats_m1),
      .burst_first_o     (burst_first),
      .burst_last_o      (burst_last),
      .burst_slot_o      (burst_slot),
      .burst_hop_o       (burst_hop),
      .retire_push_o     (row_push),
      .retire_full_i     (row_full),
      .retire_kind_o     (row_in.kind),
      .retire_hop_o      (row_in.hop),
      .retire_word_o     (row_in.word),
      .retire_position_o (row_in.position),
      .retire_slot_o     (row_in.slot),
      .retire_count_o    (row_in.count),
      .idle_o            (plan_idle)
  );

  gna_fifo #(
      .Width($bits(row_t)),
      .Depth(RowDepth)
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(stop),
      .push_i (row_push),
      .wdata_i(row_in),
      .full_o (row_full),
      .pop_i  (row_pop),
      .rdata_o(row_head),
      .empty_o(row_empty),
      .count_o(unused_row_count)
  );

  // Positions and the beat and offset of each entry, written as planned
  gna_ram_1r1w #(
      .Depth(RecordDepth),
      .Width(32),
      .HoldRead(1'b0)
  ) u_positions (
      .clk_i  (clk_i),
      .we_i   (entry_we),
      .waddr_i(entry_addr),
      .wdata_i(entry_position),
      .re_i   (read),
      .raddr_i(read_addr),
      .rdata_o(read_position)
  );

  gna_ram_1r1w #(
      .Depth(RecordDepth),
      .Width(IndexInfoWidth)
  ) u_index_info (
      .clk_i  (clk_i),
      .we_i   (entry_we),
      .waddr_i(entry_addr),
      .wdata_i(index_info),
      .re_i   (info_re[0]),
      .raddr_i(info_addr[0]),
      .rdata_o(index_info_rdata)
  );

  gna_ram_1r1w #(
      .Depth(RecordDepth),
      .Width(WeightInfoWidth)
  ) u_weight_info (
      .clk_i  (clk_i),
      .we_i   (entry_we && ctrl.cfg.edge_weight_en),
      .waddr_i(entry_addr),
      .wdata_i(weight_info),
      .re_i   (info_re[1]),
      .raddr_i(info_addr[1]),
      .rdata_o(weight_info_rdata)
  );

  // Issue reads and collect their beats
  gna_subgraph_fetch_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (stop),
      .burst_valid_i   (burst_valid),
      .burst_full_o    (burst_full),
      .burst_line_i    (burst_line),
      .burst_beats_m1_i(burst_beats_m1),
      .burst_first_i   (burst_first),
      .burst_last_i    (burst_last),
      .burst_slot_i    (burst_slot),
      .burst_hop_i     (burst_hop),
      .rd              (rd),
      .ready_valid_o   (ready_valid),
      .ready_pop_i     (ready_pop),
      .ready_block_o   (ready_block),
      .ready_slot_o    (ready_slot),
      .ready_first_o   (ready_first),
      .ready_last_o    (ready_last),
      .release_i       (done),
      .release_block_i (done_block),
      .error_o         (error),
      .error_slot_o    (error_slot),
      .idle_o          (issue_idle)
  );

  // Every beat has room reserved before its read is issued, so the buffer is
  // written as each beat arrives
  gna_ram_1r1w #(
      .Depth(BufferDepth),
      .Width(BeatWidth),
      .HoldRead(1'b0)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (rd.rsp_valid),
      .waddr_i({rd.rsp_tag[BlockWidth-1:0], rd.rsp_beat[BurstBeatsWidth-1:0]}),
      .wdata_i(rd.rsp_data),
      .re_i   (buffer_re),
      .raddr_i(buffer_raddr),
      .rdata_o(buffer_rdata)
  );

  // Share the buffer's read port between the streams
  assign index_buffer_grant = index_buffer_req && (!weight_buffer_req || !buffer_priority_q);
  assign weight_buffer_grant = weight_buffer_req && (!index_buffer_req || buffer_priority_q);
  assign buffer_re = index_buffer_req || weight_buffer_req;
  assign buffer_raddr = weight_buffer_grant ? buffer_addr[1] : buffer_addr[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      buffer_priority_q <= 1'b0;
    end else if (index_buffer_req && weight_buffer_req) begin
      buffer_priority_q <= !buffer_priority_q;
    end
  end

  // Extract column indices and weights into the record slots
  gna_subgraph_fetch_extract #(
      .ValueWidth(32)
  ) u_extract_index (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (stop),
      .block_valid_i (ready_valid[0]),
      .block_pop_o   (ready_pop[0]),
      .block_i       (ready_block[0]),
      .block_slot_i  (ready_slot[0]),
      .block_first_i (ready_first[0]),
      .block_last_i  (ready_last[0]),
      .buffer_req_o  (index_buffer_req),
      .buffer_grant_i(index_buffer_grant),
      .buffer_addr_o (buffer_addr[0]),
      .buffer_data_i (buffer_rdata),
      .info_re_o     (info_re[0]),
      .info_addr_o   (info_addr[0]),
      .info_beat_i   (index_info_rdata[IndexInfoWidth-1-:BurstBeatsWidth]),
      .info_offset_i (index_info_rdata[IndexOffsetWidth-1:0]),
      .record_we_o   (record_we[0]),
      .record_addr_o (record_addr[0]),
      .record_data_o (index_wdata),
      .done_o        (done[0]),
      .done_slot_o   (done_slot[0]),
      .done_block_o  (done_block[0]),
      .idle_o        (extract_idle[0])
  );

  gna_subgraph_fetch_extract #(
      .ValueWidth(8)
  ) u_extract_weight (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (stop),
      .block_valid_i (ready_valid[1]),
      .block_pop_o   (ready_pop[1]),
      .block_i       (ready_block[1]),
      .block_slot_i  (ready_slot[1]),
      .block_first_i (ready_first[1]),
      .block_last_i  (ready_last[1]),
      .buffer_req_o  (weight_buffer_req),
      .buffer_grant_i(weight_buffer_grant),
      .buffer_addr_o (buffer_addr[1]),
      .buffer_data_i (buffer_rdata),
      .info_re_o     (info_re[1]),
      .info_addr_o   (info_addr[1]),
      .info_beat_i   (weight_info_rdata[WeightInfoWidth-1-:BurstBeatsWidth]),
      .info_offset_i (weight_info_rdata[WeightOffsetWidth-1:0]),
      .record_we_o   (record_we[1]),
      .record_addr_o (record_addr[1]),
      .record_data_o (weight_wdata),
      .done_o        (done[1]),
      .done_slot_o   (done_slot[1]),
      .done_block_o  (done_block[1]),
      .idle_o        (extract_idle[1])
  );

  gna_ram_1r1w #(
      .Depth(RecordDepth),
      .Width(32),
      .HoldRead(1'b0)
  ) u_indices (
      .clk_i  (clk_i),
      .we_i   (record_we[0]),
      .waddr_i(record_addr[0]),
      .wdata_i(index_wdata),
      .re_i   (read),
      .raddr_i(read_addr),
      .rdata_o(read_index)
  );

  gna_ram_1r1w #(
      .Depth(RecordDepth),
      .Width(8),
      .HoldRead(1'b0)
  ) u_weights (
      .clk_i  (clk_i),
      .we_i   (record_we[1]),
      .waddr_i(record_addr[1]),
      .wdata_i(weight_wdata),
      .re_i   (read && ctrl.cfg.edge_weight_en),
      .raddr_i(read_addr),
      .rdata_o(read_weight)
  );

  // Count the bursts of each slot still to be extracted
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      records_q <= '0;
    end else if (slot_alloc && !retired) begin
      records_q <= records_q + 1'b1;
    end else if (retired && !slot_alloc) begin
      records_q <= records_q - 1'b1;
    end
  end

  for (genvar s = 0; s < SlotCount; s++) begin : g_slot
    logic [PendingWidth-1:0] opened;
    logic [PendingWidth-1:0] closed;

    always_comb begin
      opened = '0;
      closed = '0;
      for (int unsigned t = 0; t < Streams; t++) begin
        if (open[t] && (burst_slot == SlotWidth'(s))) begin
          opened = opened + 1'b1;
        end
        if (done[t] && (done_slot[t] == SlotWidth'(s))) begin
          closed = closed + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || stop) begin
        pending_q[s] <= '0;
        failed_q[s]  <= 1'b0;
      end else begin
        pending_q[s] <= pending_q[s] + opened - closed;
        if (slot_alloc && (alloc_slot == SlotWidth'(s))) begin
          failed_q[s] <= 1'b0;
        end else if (error && (error_slot == SlotWidth'(s))) begin
          failed_q[s] <= 1'b1;
        end
      end
    end

    // A record with a failed beat never retires
    assign slot_ready[s] = (pending_q[s] == '0) && !failed_q[s];
  end

  // Retire rows in table order
  for (genvar h = 0; h < MaxHops; h++) begin : g_capacity
    assign edge_capacity[h] = ctrl.cfg.hop[h].edge_capacity;
  end

  gna_subgraph_fetch_retire u_retire (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (stop),
      .start_i        (ctrl.start),
      .vertex_count_i (ctrl.cfg.vertex_count),
      .weights_i      (ctrl.cfg.edge_weight_en),
      .edge_capacity_i(edge_capacity),
      .row_valid_i    (!row_empty),
      .row_pop_o      (row_pop),
      .row_kind_i     (row_head.kind),
      .row_hop_i      (row_head.hop),
      .row_word_i     (row_head.word),
      .row_position_i (row_head.position),
      .row_slot_i     (row_head.slot),
      .row_count_i    (row_head.count),
      .slot_ready_i   (slot_ready),
      .retired_o      (retired),
      .read_o         (read),
      .read_addr_o    (read_addr),
      .read_position_i(read_position),
      .read_index_i   (read_index),
      .read_weight_i  (read_weight),
      .key            (key),
      .idle_o         (retire_idle)
  );

  assign ctrl.fetch_idle = in_empty && !vertex_valid_q && side_empty && !sampler_busy && plan_idle && row_empty
      && (records_q == '0) && issue_idle && (extract_idle == '1) && retire_idle;

endmodule
