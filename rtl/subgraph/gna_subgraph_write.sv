// Subgraph engine write unit

module gna_subgraph_write
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
#(
    // Entries of results that the unit can take after it raises hold_o
    parameter int unsigned HoldSlack = TableLatency + 2
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // Batch control from the command unit
    input  logic                                                 batch_start_i,
    input  batch_config_t                                        config_i,
    input  logic                                                 batch_finish_i,
    input  logic                                                 stop_i,
    // Results of the table in table order
           gna_sg_local_if.dst                                   result,
    output logic                                                 hold_o,
    // Write client of the memory interface
           gna_wr_if.client                                      wr,
    // Status
    output logic                                                 idle_o,
    output logic                                                 edge_error_o,
    output hop_t                                                 edge_error_hop_o,
    output logic                                                 write_error_o,
    output addr_t                                                write_error_addr_o,
    output hop_t                                                 write_error_hop_o,
    output logic               [MaxHops-1:0][EdgeCountWidth-1:0] hop_edges_o
);

  // Streams of the beat buffer
  localparam int unsigned Streams = 5;
  localparam int unsigned SeedMap = 0;
  localparam int unsigned VertexList = 1;
  localparam int unsigned RowPointers = 2;
  localparam int unsigned ColumnIndices = 3;
  localparam int unsigned EdgeWeights = 4;
  localparam int unsigned StreamWidth = $clog2(Streams);

  // Four beats of each stream make one full burst
  localparam int unsigned SlotBeats = 4;
  localparam int unsigned SlotWidth = $clog2(SlotBeats);
  localparam int unsigned SlotCount = Streams * SlotBeats;
  // Round the buffer up to a power of two so that no read index can pass its
  // end. It fits the same macros as the slots alone.
  localparam int unsigned BufferDepth = 2 ** $clog2(SlotCount);
  localparam int unsigned BufferAddrWidth = $clog2(BufferDepth);
  localparam int unsigned BeatOffsetWidth = $clog2(BeatBytes);
  localparam int unsigned BeatAddrWidth = AddrWidth - BeatOffsetWidth;
  localparam int unsigned BeatCountWidth = $clog2(BeatBytes + 1);
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned PageBeatWidth = $clog2(PageBeats);

  // A result is counted in its queue three cycles after it arrives (input stage,
  // push, registered hold_o), so the queues keep room for HoldSlack results plus
  // three. Each result adds at most one entry to a queue. The queue is the next
  // power of two, which leaves a few entries for the cycle that an assembled beat
  // waits for the buffer's write port.
  localparam int unsigned HoldMargin = HoldSlack + 3;
  localparam int unsigned QueueDepth = 2 ** $clog2(HoldMargin + 1);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  // Bursts requested and not answered, and bursts whose data is not yet sent
  localparam int unsigned ResponseDepth = 8;
  localparam int unsigned BurstDepth = 4;
  // Beats read from the buffer and not yet sent, so reads run back to back
  localparam int unsigned OutputDepth = 4;

  typedef logic [BeatAddrWidth-1:0] beat_addr_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [StreamWidth-1:0] stream_t;
  typedef logic [SlotWidth:0] ring_ptr_t;

  typedef struct packed {
    stream_t              stream;
    logic [SlotWidth-1:0] slot;
    logic [2:0]           beats;
  } burst_t;

  // A burst awaiting its response
  typedef struct packed {
    hop_t  hop;
    addr_t addr;
  } response_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } out_beat_t;

  // Batch control
  logic                                                           active_q;
  logic                                                           halted_q;
  logic                                                           halt;
  logic                                                           response_take;
  logic                                                           stopped_q;
  logic                                                           finish_q;
  logic                                                           finish_seen_q;

  // Input stage
  logic                                                           in_valid_q;
  logic                                                           in_has_key_q;
  global_id_t                                                     in_key_q;
  local_id_t                                                      in_local_id_q;
  logic                                                           in_fresh_q;
  logic                                                           in_row_last_q;
  hop_t                                                           in_hop_q;
  logic        [                        7:0]                      in_weight_q;

  // Hop state
  hop_t                                                           hop_q;
  logic        [         EdgeCountWidth-1:0]                      position_q;
  logic        [         EdgeCountWidth-1:0]                      edges_q;
  logic        [                MaxHops-1:0][ EdgeCountWidth-1:0] hop_edges_q;
  logic                                                           new_hop;
  logic                                                           in_new_hop_q;
  logic        [         EdgeCountWidth-1:0]                      position;
  logic        [         EdgeCountWidth-1:0]                      edges_after;
  logic        [         EdgeCountWidth-1:0]                      capacity_q;
  logic                                                           is_edge;
  logic                                                           over;
  logic                                                           edge_ok;
  logic                                                           take;

  // Stream entries
  logic        [                Streams-1:0]                      push;
  logic        [                Streams-1:0]                      close;
  logic        [                Streams-1:0]                      open;
  logic        [                Streams-1:0]                      has_value;
  logic        [                Streams-1:0][               31:0] value;
  logic        [                Streams-1:0][QueueCountWidth-1:0] queue_count;
  addr_t       [                Streams-1:0][          MaxHops:0] base;
  logic        [                Streams-1:0]                      beat_valid;
  beat_t       [                Streams-1:0]                      beat_data;
  beat_addr_t  [                Streams-1:0]                      beat_addr;
  beat_count_t [                Streams-1:0]                      beat_bytes;
  logic        [                Streams-1:0]                      beat_last;
  hop_t        [                Streams-1:0]                      beat_hop;
  logic        [                Streams-1:0]                      mark_last;
  logic        [                Streams-1:0]                      pack_empty;
  logic        [                Streams-1:0]                      room;
  logic        [                Streams-1:0]                      write_request;
  logic        [                Streams-1:0]                      write_grant;
  stream_t                                                        write_stream;
  stream_t                                                        write_rr_q;
  logic                                                           hold_q;

  // Beat buffer
  logic                                                           buffer_we_q;
  logic        [        BufferAddrWidth-1:0]                      buffer_waddr_q;
  beat_t                                                          buffer_wdata_q;
  logic                                                           buffer_re;
  logic        [        BufferAddrWidth-1:0]                      buffer_raddr;
  beat_t                                                          buffer_rdata;
  ring_ptr_t   [                Streams-1:0]                      write_ptr_q;
  ring_ptr_t   [                Streams-1:0]                      form_ptr_q;
  ring_ptr_t   [                Streams-1:0]                      read_ptr_q;
  beat_addr_t  [              SlotCount-1:0]                      slot_addr_q;
  beat_count_t [              SlotCount-1:0]                      slot_bytes_q;
  beat_count_t [            BufferDepth-1:0]                      slot_bytes;
  logic        [              SlotCount-1:0]                      slot_last_q;
  hop_t        [              SlotCount-1:0]                      slot_hop_q;

  // Burst forming
  logic        [                Streams-1:0]                      burst_ready;
  logic        [                Streams-1:0][                2:0] burst_beats;
  logic        [                Streams-1:0]                      burst_ready_q;
  logic        [                Streams-1:0][                2:0] burst_beats_q;
  beat_addr_t  [                Streams-1:0]                      head_addr_q;
  hop_t        [                Streams-1:0]                      head_hop_q;
  logic        [                Streams-1:0]                      form_grant;
  stream_t                                                        form_stream;
  stream_t                                                        form_rr_q;
  logic                                                           form;
  logic                                                           req_valid_q;
  addr_t                                                          req_addr_q;
  logic        [          ReqBeatsWidth-1:0]                      req_beats_m1_q;
  burst_t                                                         req_burst_q;
  hop_t                                                           req_hop_q;
  logic                                                           req_accept;

  // Data and responses
  burst_t                                                         burst_head;
  logic                                                           burst_empty;
  logic                                                           burst_pop;
  logic        [                        2:0]                      burst_beat_q;
  logic        [   $clog2(BurstDepth+1)-1:0]                      burst_count;
  logic                                                           read_valid_q;
  strb_t                                                          read_strb_q;
  logic                                                           read_last_q;
  logic        [        BufferAddrWidth-1:0]                      read_slot;
  out_beat_t                                                      out_push_beat;
  out_beat_t                                                      out_head;
  logic                                                           out_empty;
  logic        [  $clog2(OutputDepth+1)-1:0]                      out_count;
  logic                                                           out_pop;
  response_t                                                      response_head;
  logic                                                           response_empty;
  logic                                                           response_full;
  logic                                                           busy;
  logic        [                Streams-1:0]                      unused_queue_full;
  logic                                                           unused_burst_full;
  logic                                                           unused_out_full;
  logic        [$clog2(ResponseDepth+1)-1:0]                      unused_response_count;
  logic                                                           idle_q;

  // Batch state
  assign halt = stop_i || over || (wr.rsp_valid && wr.rsp_err);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      halted_q      <= 1'b0;
      finish_q      <= 1'b0;
      finish_seen_q <= 1'b0;
    end else begin
      finish_q <= batch_finish_i && active_q && !halted_q;
      if (finish_q) begin
        finish_seen_q <= 1'b1;
      end
      if (batch_start_i) begin
        active_q      <= 1'b1;
        halted_q      <= 1'b0;
        finish_seen_q <= 1'b0;
      end else if (halt && active_q) begin
        halted_q <= 1'b1;
      end
    end
  end

  // Register the results. Drop a result whose lookup failed here, because it
  // must leave no entry, edge position or row end in any array.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || batch_start_i) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= result.valid && (result.status == LookupOk) && (result.data_err == DataOk)
          && active_q && !halted_q && !halt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result.valid) begin
      in_has_key_q  <= result.has_key;
      in_key_q      <= result.key;
      in_local_id_q <= result.local_id;
      in_fresh_q    <= result.fresh;
      in_row_last_q <= result.row_last;
      in_hop_q      <= result.hop;
      in_weight_q   <= result.weight;
      capacity_q    <= '0;
      for (int unsigned h = 1; h <= MaxHops; h++) begin
        if (32'(result.hop) == h) begin
          capacity_q <= config_i.hop[h-1].edge_capacity;
        end
      end
      // Compare with the hop that the previous result leaves, a stage early
      in_new_hop_q <= (result.hop != (batch_start_i ? '0 : (take ? in_hop_q : hop_q)));
    end
  end

  // Place the result among the edges of its hop
  assign new_hop = in_new_hop_q;
  assign position = new_hop ? '0 : position_q;
  assign is_edge = in_valid_q && !halted_q && in_has_key_q && (in_hop_q != '0);
  assign over = is_edge && (position >= capacity_q);
  assign edge_ok = is_edge && !over;
  assign edges_after = (new_hop ? '0 : edges_q) + EdgeCountWidth'(edge_ok);
  assign take = in_valid_q && !halted_q && !over;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || batch_start_i) begin
      hop_q            <= '0;
      position_q       <= '0;
      edges_q          <= '0;
      hop_edges_q      <= '0;
      edge_error_o     <= 1'b0;
      edge_error_hop_o <= '0;
    end else begin
      edge_error_o <= over;
      if (over) begin
        edge_error_hop_o <= in_hop_q;
      end
      if (take) begin
        hop_q      <= in_hop_q;
        position_q <= position + EdgeCountWidth'(is_edge);
        edges_q    <= edges_after;
        if (edge_ok) begin
          for (int unsigned h = 1; h <= MaxHops; h++) begin
            if (32'(in_hop_q) == h) begin
              hop_edges_q[h-1] <= hop_edges_q[h-1] + 1'b1;
            end
          end
        end
      end
    end
  end

  assign hop_edges_o = hop_edges_q;

  // Turn the result into entries of the five streams
  always_comb begin
    close = '0;
    open = '0;
    has_value = '0;
    value = '0;

    if (finish_q) begin
      close = '1;
    end else if (take) begin
      if (in_hop_q == '0) begin
        has_value[SeedMap] = 1'b1;
        value[SeedMap] = 32'(in_local_id_q);
      end else begin
        close[SeedMap] = new_hop && (hop_q == '0);
      end

      has_value[VertexList] = in_fresh_q;
      value[VertexList] = 32'(in_key_q);

      if (in_hop_q != '0) begin
        close[RowPointers] = new_hop;
        close[ColumnIndices] = new_hop;
        close[EdgeWeights] = new_hop;
        open[RowPointers] = new_hop;
        has_value[RowPointers] = in_row_last_q;
        value[RowPointers] = 32'(edges_after);
        has_value[ColumnIndices] = edge_ok;
        value[ColumnIndices] = 32'(in_local_id_q);
        has_value[EdgeWeights] = edge_ok && config_i.edge_weight_en;
        value[EdgeWeights] = 32'(in_weight_q);
      end
    end
  end

  assign push = close | open | has_value;

  // Array bases by hop
  always_comb begin
    for (int unsigned s = 0; s < Streams; s++) begin
      for (int unsigned h = 0; h <= MaxHops; h++) begin
        base[s][h] = '0;
      end
    end
    for (int unsigned h = 0; h <= MaxHops; h++) begin
      base[SeedMap][h] = config_i.seed_map_addr;
      base[VertexList][h] = config_i.vertex_list_addr;
    end
    for (int unsigned h = 1; h <= MaxHops; h++) begin
      base[RowPointers][h]   = config_i.hop[h-1].row_ptr_addr;
      base[ColumnIndices][h] = config_i.hop[h-1].col_idx_addr;
      base[EdgeWeights][h]   = config_i.hop[h-1].edge_weight_addr;
    end
  end

  // Queue and assemble each stream
  for (genvar s = 0; s < Streams; s++) begin : g_stream
    gna_subgraph_write_pack #(
        .EntryBytes((s == EdgeWeights) ? 1 : 4),
        .QueueDepth(QueueDepth)
    ) u_pack (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (batch_start_i || halt || halted_q),
        .push_i      (push[s]),
        .close_i     (close[s]),
        .open_i      (open[s]),
        .has_value_i (has_value[s]),
        .hop_i       (finish_q ? hop_q : in_hop_q),
        .value_i     (value[s]),
        .full_o      (unused_queue_full[s]),
        .count_o     (queue_count[s]),
        .base_i      (base[s]),
        .beat_valid_o(beat_valid[s]),
        .beat_data_o (beat_data[s]),
        .beat_addr_o (beat_addr[s]),
        .beat_bytes_o(beat_bytes[s]),
        .beat_last_o (beat_last[s]),
        .beat_hop_o  (beat_hop[s]),
        .grant_i     (write_grant[s]),
        .mark_last_o (mark_last[s]),
        .empty_o     (pack_empty[s])
    );

    assign room[s] = ((write_ptr_q[s] - read_ptr_q[s]) != ring_ptr_t'(SlotBeats));
    assign write_request[s] = beat_valid[s] && room[s] && !halted_q;
  end

  // Hold the table while any queue is short of room for the results in flight
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= 1'b0;
      for (int unsigned s = 0; s < Streams; s++) begin
        if (32'(queue_count[s]) > QueueDepth - HoldMargin) begin
          hold_q <= 1'b1;
        end
      end
    end
  end

  assign hold_o = hold_q;

  // Find the first requesting stream at or after the start
  function automatic stream_t pick_stream(input logic [Streams-1:0] request, input stream_t start);
    stream_t picked;
    logic    found;
    picked = '0;
    found  = 1'b0;
    for (int unsigned k = 0; k < Streams; k++) begin
      stream_t s;
      s = stream_t'((32'(start) + k) % Streams);
      if (request[s] && !found) begin
        picked = s;
        found  = 1'b1;
      end
    end
    return picked;
  endfunction

  // Step a round-robin pointer past the stream just served
  function automatic stream_t next_stream(input stream_t served);
    return (32'(served) == Streams - 1) ? '0 : served + 1'b1;
  endfunction

  // Pick one assembled beat per cycle, round robin
  assign write_stream = pick_stream(write_request, write_rr_q);
  assign write_grant  = (write_request != '0) ? (Streams'(1) << write_stream) : '0;

  // Write the picked beat into the buffer a cycle later
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      buffer_we_q <= 1'b0;
      write_rr_q  <= '0;
    end else begin
      buffer_we_q <= (write_grant != '0);
      if (write_grant != '0) begin
        write_rr_q <= next_stream(write_stream);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Streams; s++) begin
      if (write_grant[s]) begin
        buffer_waddr_q <= BufferAddrWidth'(s * SlotBeats + 32'(write_ptr_q[s][SlotWidth-1:0]));
        buffer_wdata_q <= beat_data[s];
      end
    end
  end

  gna_ram_1r1w #(
      .Depth(BufferDepth),
      .Width(BeatWidth)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (buffer_we_q),
      .waddr_i(buffer_waddr_q),
      .wdata_i(buffer_wdata_q),
      .re_i   (buffer_re),
      .raddr_i(buffer_raddr),
      .rdata_o(buffer_rdata)
  );

  // Ring pointers. A stop drops the beats not yet in a requested burst.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || batch_start_i) begin
      write_ptr_q <= '0;
      form_ptr_q  <= '0;
      read_ptr_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < Streams; s++) begin
        if (halt || halted_q) begin
          write_ptr_q[s] <= form_ptr_q[s] + ((form_grant[s] && form) ? ring_ptr_t'(burst_beats_q[s]) : '0);
        end else if (write_grant[s]) begin
          write_ptr_q[s] <= write_ptr_q[s] + 1'b1;
        end
        if (form_grant[s] && form) begin
          form_ptr_q[s] <= form_ptr_q[s] + ring_ptr_t'(burst_beats_q[s]);
        end
        if (buffer_re && (burst_head.stream == stream_t'(s))) begin
          read_ptr_q[s] <= read_ptr_q[s] + 1'b1;
        end
      end
    end
  end

  // Slot details, set when the beat is picked
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Streams; s++) begin
      if (write_grant[s]) begin
        slot_addr_q[s*SlotBeats+32'(write_ptr_q[s][SlotWidth-1:0])]  <= beat_addr[s];
        slot_bytes_q[s*SlotBeats+32'(write_ptr_q[s][SlotWidth-1:0])] <= beat_bytes[s];
        slot_hop_q[s*SlotBeats+32'(write_ptr_q[s][SlotWidth-1:0])]   <= beat_hop[s];
      end
    end
  end

  // Pad the slot sizes out to the buffer's depth
  for (genvar i = 0; i < BufferDepth; i++) begin : g_slot_bytes
    if (i < SlotCount) begin : g_slot
      assign slot_bytes[i] = slot_bytes_q[i];
    end else begin : g_spare
      assign slot_bytes[i] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_last_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Streams; s++) begin
        if (write_grant[s]) begin
          slot_last_q[s*SlotBeats+32'(write_ptr_q[s][SlotWidth-1:0])] <= beat_last[s];
        end else if (mark_last[s]) begin
          slot_last_q[s*SlotBeats+32'(SlotWidth'(write_ptr_q[s][SlotWidth-1:0]-1'b1))] <= 1'b1;
        end
      end
    end
  end

  // Size the burst that each stream could request, a cycle ahead. A stream's
  // figures are stale only in the cycle after its burst is formed, while the
  // request is still presented and no burst is formed.
  for (genvar s = 0; s < Streams; s++) begin : g_form
    ring_ptr_t                     available;
    logic      [  PageBeatWidth:0] to_page;
    logic      [              2:0] limit;
    logic      [PageBeatWidth-1:0] head_page_beat;

    assign available = write_ptr_q[s] - form_ptr_q[s];
    assign head_page_beat = slot_addr_q[s*SlotBeats+32'(form_ptr_q[s][SlotWidth-1:0])][PageBeatWidth-1:0];
    assign to_page = (PageBeatWidth + 1)'(PageBeats) - (PageBeatWidth + 1)'(head_page_beat);
    assign limit = (to_page < 4) ? 3'(to_page) : 3'd4;

    always_comb begin
      burst_ready[s] = 1'b0;
      burst_beats[s] = limit;
      for (int k = SlotBeats - 1; k >= 0; k--) begin
        if ((k < 32'(available)) && (k < 32'(limit))
            && slot_last_q[s*SlotBeats+32'(SlotWidth'(form_ptr_q[s][SlotWidth-1:0]+SlotWidth'(k)))]) begin
          burst_ready[s] = 1'b1;
          burst_beats[s] = 3'(k + 1);
        end
      end
      if (32'(available) >= 32'(limit)) begin
        burst_ready[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || batch_start_i) begin
      burst_ready_q <= '0;
      burst_beats_q <= '0;
    end else begin
      burst_ready_q <= burst_ready;
      burst_beats_q <= burst_beats;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Streams; s++) begin
      head_addr_q[s] <= slot_addr_q[s*SlotBeats+32'(form_ptr_q[s][SlotWidth-1:0])];
      head_hop_q[s]  <= slot_hop_q[s*SlotBeats+32'(form_ptr_q[s][SlotWidth-1:0])];
    end
  end

  // Pick one stream's burst, round robin, so that every stream is served
  assign form_stream = pick_stream(burst_ready_q, form_rr_q);
  assign form_grant = (burst_ready_q != '0) ? (Streams'(1) << form_stream) : '0;

  assign form = !req_valid_q && !halted_q && !halt && (form_grant != '0)
      && !response_full
      && (32'(burst_count) < BurstDepth);
  assign req_accept = req_valid_q && wr.req_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || batch_start_i) begin
      req_valid_q <= 1'b0;
      form_rr_q   <= '0;
    end else begin
      if (form) begin
        req_valid_q <= 1'b1;
        form_rr_q   <= next_stream(form_stream);
      end else if (req_accept) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Streams; s++) begin
      if (form && form_grant[s]) begin
        req_addr_q <= {head_addr_q[s], BeatOffsetWidth'(0)};
        req_hop_q <= head_hop_q[s];
        req_beats_m1_q <= ReqBeatsWidth'(burst_beats_q[s] - 1'b1);
        req_burst_q.stream <= stream_t'(s);
        req_burst_q.slot <= form_ptr_q[s][SlotWidth-1:0];
        req_burst_q.beats <= burst_beats_q[s];
      end
    end
  end

  assign wr.req_valid = req_valid_q;
  assign wr.req_addr = req_addr_q;
  assign wr.req_beats_m1 = req_beats_m1_q;

  // Bursts whose request is taken, in order, for their data
  gna_fifo #(
      .Width($bits(burst_t)),
      .Depth(BurstDepth)
  ) u_bursts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (req_accept),
      .wdata_i(req_burst_q),
      .full_o (unused_burst_full),
      .pop_i  (burst_pop),
      .rdata_o(burst_head),
      .empty_o(burst_empty),
      .count_o(burst_count)
  );

  // Read the beats of the head burst while the output queue has room
  assign buffer_re = !burst_empty && (32'(out_count) + 32'(read_valid_q) < OutputDepth);
  assign read_slot = BufferAddrWidth'(32'(burst_head.stream) * SlotBeats
      + 32'(SlotWidth'(burst_head.slot + SlotWidth'(burst_beat_q))));
  assign buffer_raddr = read_slot;
  assign burst_pop = buffer_re && (burst_beat_q == burst_head.beats - 1'b1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      burst_beat_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= buffer_re;
      if (burst_pop) begin
        burst_beat_q <= '0;
      end else if (buffer_re) begin
        burst_beat_q <= burst_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (buffer_re) begin
      read_strb_q <= strb_t'((65'(1) << slot_bytes[read_slot]) - 1'b1);
      read_last_q <= burst_pop;
    end
  end

  assign out_push_beat = '{data: buffer_rdata, strb: read_strb_q, last: read_last_q};

  gna_fifo #(
      .Width($bits(out_beat_t)),
      .Depth(OutputDepth)
  ) u_output (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (read_valid_q),
      .wdata_i(out_push_beat),
      .full_o (unused_out_full),
      .pop_i  (out_pop),
      .rdata_o(out_head),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign out_pop = !out_empty && wr.data_ready;
  assign wr.data_valid = !out_empty;
  assign wr.data = out_head.data;
  assign wr.strb = out_head.strb;
  assign wr.data_last = out_head.last;
  assign wr.data_mark = '0;

  // Addresses and hops of the bursts awaiting their responses
  // The memory interface drops the bursts that a stopped batch has not yet
  // issued, and with them their responses, so a stop forgets every burst
  always_ff @(posedge clk_i) begin
    if (!rst_ni || batch_start_i) begin
      stopped_q <= 1'b0;
    end else if (stop_i) begin
      stopped_q <= 1'b1;
    end
  end

  assign response_take = wr.rsp_valid && !stop_i && !stopped_q;

  gna_fifo #(
      .Width($bits(response_t)),
      .Depth(ResponseDepth)
  ) u_responses (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(stop_i),
      .push_i (req_accept && !stop_i),
      .wdata_i(response_t'{hop: req_hop_q, addr: req_addr_q}),
      .full_o (response_full),
      .pop_i  (response_take),
      .rdata_o(response_head),
      .empty_o(response_empty),
      .count_o(unused_response_count)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_error_o      <= 1'b0;
      write_error_addr_o <= '0;
      write_error_hop_o  <= '0;
    end else begin
      write_error_o <= response_take && wr.rsp_err;
      if (response_take && wr.rsp_err) begin
        write_error_addr_o <= response_head.addr;
        write_error_hop_o  <= response_head.hop;
      end
    end
  end

  // Idle once the batch has ended or stopped and nothing is outstanding
  assign busy = in_valid_q || finish_q || (pack_empty != '1) || (write_ptr_q != read_ptr_q)
      || buffer_we_q || req_valid_q || !burst_empty || read_valid_q || !out_empty || !response_empty;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else if (batch_start_i) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !busy && (!active_q || halted_q || finish_seen_q);
    end
  end

  assign idle_o = idle_q;

endmodule
