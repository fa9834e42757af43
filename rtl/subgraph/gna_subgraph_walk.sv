// Subgraph engine frontier walk

module gna_subgraph_walk
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
          gna_sg_ctrl_if.walk ctrl,
    input vertex_count_t      local_count_i,
          gna_sg_vlist_if.src vlist,
          gna_rd_if.client    rd,
          gna_sg_front_if.src front
);

  localparam int unsigned LineOffsetWidth = $clog2(BeatBytes);
  localparam int unsigned LineWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned WordsPerLine = BeatBytes / 4;
  localparam int unsigned WordIndexWidth = $clog2(WordsPerLine);
  localparam int unsigned MaxBurst = 4;
  // Row-pointer line: the base plus the vertex's line, whose carry picks one of
  // two upper halves of the base
  localparam int unsigned VertexLineWidth = GlobalIdWidth - WordIndexWidth;
  localparam int unsigned BaseHighWidth = LineWidth - VertexLineWidth;

  // Row-pointer buffer
  localparam int unsigned Slots = 64;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned SlotCountWidth = $clog2(Slots + 1);

  // Seed lines in flight or buffered
  localparam int unsigned SeedSlots = 8;
  localparam int unsigned SeedSlotWidth = $clog2(SeedSlots);
  localparam int unsigned SeedLineWidth = SeedCountWidth - WordIndexWidth + 1;

  // Row-pointer reads between the vertex list and the read port
  localparam int unsigned RequestDepth = 4;
  localparam int unsigned RequestCountWidth = $clog2(RequestDepth + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned BeatCountWidth = 8;

  // Read tag: hop, then the slot and global ID of a row-pointer read, or the
  // first line of a seed burst
  localparam int unsigned TagSlotLsb = GlobalIdWidth;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SeedLineWidth-1:0] seed_line_t;
  typedef logic [LineWidth-1:0] line_t;

  // One row-pointer read waiting for the read port
  typedef struct packed {
    hop_t       hop;
    slot_t      slot;
    global_id_t vertex;
  } request_t;

  // Row-pointer buffer entry, two groups of 64 bits that are written apart
  typedef struct packed {
    logic [31:0] high_pad;
    logic [31:0] rp_hi;
    hop_t        hop;
    logic [5:0]  low_pad;
    global_id_t  vertex;
    logic [31:0] rp_lo;
  } entry_t;

  // Item waiting for the fetch
  typedef struct packed {
    hop_t          hop;
    logic [31:0]   vertex;
    vertex_count_t position;
    logic [31:0]   rp_lo;
    logic [31:0]   rp_hi;
  } item_t;

  localparam int unsigned SlotEntryWidth = $bits(entry_t);

  // Batch state
  logic                                  running_q;
  logic                                  halt;
  logic                                  live;
  logic                                  complete;
  logic          [   BeatCountWidth-1:0] beats_due_q;
  logic                                  rd_take;
  logic          [   BeatCountWidth-1:0] beats_issued;

  // Seed list
  seed_line_t                            seed_lines;
  logic          [   WordIndexWidth-1:0] seed_end_lane;
  seed_line_t                            seed_issue_q;
  seed_line_t                            seed_load_q;
  seed_line_t                            seed_out_line_q;
  logic                                  seed_loaded_q;
  logic          [   WordIndexWidth-1:0] seed_lane_q;
  logic          [   WordIndexWidth-1:0] seed_last_lane;
  logic          [        SeedSlots-1:0] seed_valid_q;
  seed_line_t                            seed_count_lines;
  seed_line_t                            seed_last_line;
  logic          [      SeedSlotWidth:0] seed_free;
  seed_line_t                            seed_left;
  logic          [                  2:0] seed_beats;
  logic                                  seed_issue;
  logic                                  seed_return;
  logic          [    SeedSlotWidth-1:0] seed_return_slot;
  logic                                  seed_load;
  logic                                  seed_push;
  logic                                  seed_line_end;
  logic                                  seeds_done;
  beat_t                                 seed_rdata;
  logic          [                 31:0] seed_word;

  // Vertex list reads
  hop_t                                  walk_hop_q;
  vertex_count_t                         walk_index_q;
  logic                                  walk_done_q;
  hop_t                                  limit_hop_q;
  logic                                  limit_valid;
  logic                                  hop_known_q;
  vertex_count_t                         hop_size_q;
  vertex_count_t                         count_q;
  logic                                  walk_more;
  logic                                  walk_hop_end;
  logic                                  list_take;
  logic          [                  1:0] list_valid_q;
  hop_t                                  list_hop_q           [2];
  slot_t                                 list_slot_q          [2];
  logic          [RequestCountWidth-1:0] request_count;
  logic          [                  1:0] list_pending;
  logic                                  request_room;
  request_t                              request_in;
  request_t                              request_head;
  logic                                  request_empty;
  logic                                  request_pop;

  // Row-pointer slots
  slot_t                                 alloc_q;
  slot_t                                 head_q;
  logic          [   SlotCountWidth-1:0] slots_used_q;
  logic                                  slot_free;
  logic          [            Slots-1:0] lo_valid_q;
  logic          [            Slots-1:0] hi_valid_q;
  logic                                  head_read;
  logic                                  slot_done;
  logic                                  head_read_q;

  // Read request register
  line_t                                 seed_base_q;
  logic          [  VertexLineWidth-1:0] row_ptr_low_q;
  logic          [    BaseHighWidth-1:0] row_ptr_high_q;
  logic          [    BaseHighWidth-1:0] row_ptr_high_carry_q;
  logic          [    VertexLineWidth:0] row_ptr_low_sum;
  line_t                                 row_ptr_line;
  logic                                  req_valid_q;
  addr_t                                 req_addr_q;
  logic          [    ReqBeatsWidth-1:0] req_beats_m1_q;
  read_tag_t                             req_tag_q;
  logic                                  req_load;

  // Row-pointer returns
  hop_t                                  rsp_hop;
  logic          [   WordIndexWidth-1:0] rsp_word;
  logic                                  rsp_split;
  logic          [   WordIndexWidth-1:0] rsp_next_word;
  logic                                  ret_valid_q;
  slot_t                                 ret_slot_q;
  logic                                  ret_lo_q;
  logic                                  ret_hi_q;
  entry_t                                ret_entry_q;
  entry_t                                head_entry;
  logic          [                 37:0] unused_pad;

  // Output
  item_t                                 out_in;
  item_t                                 out_head;
  logic                                  out_push;
  logic                                  out_pop;
  logic                                  out_empty;
  logic          [    OutCountWidth-1:0] out_count;
  logic                                  out_room;
  logic                                  unused_request_full;
  logic                                  unused_out_full;
  hop_t                                  out_hop_q;
  vertex_count_t                         out_next_q;
  vertex_count_t                         out_position;

  // Run from start until stop or until the last hop is presented. Keep the stop
  // off the outputs, since it arrives late from the command unit, so they may
  // stay valid in the first cycle of a stop. The memory interface drops a read
  // taken then, the fetch ignores the item, and the walk ignores the list data.
  // The seed and read request logic, whose registers the stop clears, takes
  // running_q as well, which keeps the stop off its adders.
  assign halt = ctrl.stop;
  assign live = running_q && !halt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (ctrl.start) begin
      running_q <= 1'b1;
    end else if (halt || complete) begin
      running_q <= 1'b0;
    end
  end

  // Count read beats not yet returned. The memory interface drops the requests
  // and returns of a stopped batch, so a stop clears the count.
  assign rd_take = rd.req_valid && rd.req_ready;
  assign beats_issued = rd_take ? BeatCountWidth'(rd.req_beats_m1) + 1'b1 : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctrl.stop) begin
      beats_due_q <= '0;
    end else begin
      beats_due_q <= beats_due_q + beats_issued - BeatCountWidth'(rd.rsp_valid);
    end
  end

  assign ctrl.walk_idle = !running_q && (beats_due_q == '0);

  // Size the seed list once at start, since the configuration holds until the next one
  assign seed_count_lines = seed_line_t'((ctrl.cfg.seed_count
      + SeedCountWidth'(WordsPerLine - 1)) >> WordIndexWidth);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seed_lines     <= '0;
      seed_last_line <= '0;
      seed_end_lane  <= '0;
    end else if (ctrl.start) begin
      seed_lines     <= seed_count_lines;
      seed_last_line <= seed_count_lines - 1'b1;
      seed_end_lane  <= WordIndexWidth'(ctrl.cfg.seed_count - 1'b1);
    end
  end

  assign seed_last_lane = (seed_out_line_q == seed_last_line) ? seed_end_lane : '1;

  // Count the lines left to read and the free slots, to keep the burst size
  // off a subtraction
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seed_left <= '0;
      seed_free <= '0;
    end else if (ctrl.start) begin
      seed_left <= seed_count_lines;
      seed_free <= (SeedSlotWidth + 1)'(SeedSlots);
    end else if (halt) begin
      seed_left <= '0;
      seed_free <= '0;
    end else begin
      if (req_load && seed_issue) begin
        seed_left <= seed_left - seed_line_t'(seed_beats);
      end
      seed_free <= seed_free + (SeedSlotWidth + 1)'(seed_load)
          - ((req_load && seed_issue) ? (SeedSlotWidth + 1)'(seed_beats) : '0);
    end
  end

  // Size the next seed burst by the lines left and the free slots
  always_comb begin
    seed_beats = 3'(MaxBurst);
    if (seed_left < seed_line_t'(seed_beats)) begin
      seed_beats = 3'(seed_left);
    end
    if (seed_free < (SeedSlotWidth + 1)'(seed_beats)) begin
      seed_beats = 3'(seed_free);
    end
  end

  assign seed_issue = running_q && (seed_beats != '0);

  // Seed beats land in their slot of the line ring
  assign rsp_hop = rd.rsp_tag[TagHopLsb+:HopWidth];
  assign seed_return = rd.rsp_valid && (rsp_hop == '0) && !rd.rsp_err && live;
  assign seed_return_slot = SeedSlotWidth'(rd.rsp_tag) + SeedSlotWidth'(rd.rsp_beat);

  gna_ram_1r1w #(
      .Depth(SeedSlots),
      .Width(BeatWidth)
  ) u_seed_ram (
      .clk_i  (clk_i),
      .we_i   (seed_return),
      .waddr_i(seed_return_slot),
      .wdata_i(rd.rsp_data),
      .re_i   (seed_load),
      .raddr_i(SeedSlotWidth'(seed_load_q)),
      .rdata_o(seed_rdata)
  );

  // Load the next line when the lanes of the current one are out
  assign seed_push = running_q && seed_loaded_q && out_room;
  assign seed_line_end = seed_push && (seed_lane_q == seed_last_lane);
  assign seed_load = running_q && (!seed_loaded_q || seed_line_end) && (seed_load_q != seed_lines)
      && seed_valid_q[SeedSlotWidth'(seed_load_q)];
  assign seeds_done = (seed_load_q == seed_lines) && !seed_loaded_q;
  assign seed_word = seed_rdata[seed_lane_q*32+:32];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctrl.start || halt) begin
      seed_issue_q    <= '0;
      seed_load_q     <= '0;
      seed_out_line_q <= '0;
      seed_loaded_q   <= 1'b0;
      seed_lane_q     <= '0;
      seed_valid_q    <= '0;
    end else begin
      if (req_load && seed_issue) begin
        seed_issue_q <= seed_issue_q + seed_line_t'(seed_beats);
      end

      if (seed_load) begin
        seed_load_q     <= seed_load_q + 1'b1;
        seed_out_line_q <= seed_load_q;
        seed_loaded_q   <= 1'b1;
        seed_lane_q     <= '0;
      end else if (seed_line_end) begin
        seed_loaded_q <= 1'b0;
        seed_lane_q   <= '0;
      end else if (seed_push) begin
        seed_lane_q <= seed_lane_q + 1'b1;
      end

      for (int unsigned s = 0; s < SeedSlots; s++) begin
        if (seed_load && (SeedSlotWidth'(seed_load_q) == SeedSlotWidth'(s))) begin
          seed_valid_q[s] <= 1'b0;
        end else if (seed_return && (seed_return_slot == SeedSlotWidth'(s))) begin
          seed_valid_q[s] <= 1'b1;
        end
      end
    end
  end

  // Frontier of the walk's hop: the table's count until the hop before has
  // been presented in full, then its final size. Register both a cycle late to
  // keep the inputs off the list request. A late count is never above the real
  // one, and the limit is used only once it belongs to the walk's current hop.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctrl.start || halt) begin
      limit_hop_q <= '0;
    end else begin
      limit_hop_q <= walk_hop_q;
    end
  end

  always_ff @(posedge clk_i) begin
    hop_known_q <= (ctrl.hops_done >= {1'b0, walk_hop_q});
    hop_size_q  <= ctrl.hop_ids[walk_hop_q-1'b1];
    count_q     <= local_count_i;
  end

  assign limit_valid = (limit_hop_q == walk_hop_q);
  assign walk_more = limit_valid
      && (hop_known_q ? (walk_index_q < hop_size_q) : (walk_index_q < count_q));
  assign walk_hop_end = limit_valid && hop_known_q && (walk_index_q == hop_size_q);

  // Read the vertex list while a slot and room for the read are free
  assign list_pending = 2'(list_valid_q[0]) + 2'(list_valid_q[1]);
  assign request_room = (RequestCountWidth'(list_pending) + request_count)
      < RequestCountWidth'(RequestDepth);
  assign slot_free = (slots_used_q != SlotCountWidth'(Slots));
  assign vlist.req_valid = running_q && !walk_done_q && walk_more && slot_free && request_room;
  assign vlist.req_local_id = local_id_t'(walk_index_q);
  assign list_take = vlist.req_valid && vlist.req_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctrl.start || halt) begin
      walk_hop_q   <= hop_t'(1);
      walk_index_q <= '0;
      walk_done_q  <= 1'b0;
    end else if (list_take) begin
      walk_index_q <= walk_index_q + 1'b1;
    end else if (live && !walk_done_q && walk_hop_end) begin
      if (walk_hop_q == ctrl.cfg.hops) begin
        walk_done_q <= 1'b1;
      end else begin
        walk_hop_q   <= walk_hop_q + 1'b1;
        walk_index_q <= '0;
      end
    end
  end

  // Carry the hop and slot of each list read to its data
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctrl.start || halt) begin
      list_valid_q <= '0;
    end else begin
      list_valid_q <= {list_valid_q[0], list_take};
    end
  end

  always_ff @(posedge clk_i) begin
    list_hop_q[0]  <= walk_hop_q;
    list_slot_q[0] <= alloc_q;
    list_hop_q[1]  <= list_hop_q[0];
    list_slot_q[1] <= list_slot_q[0];
  end

  assign request_in = '{hop: list_hop_q[1], slot: list_slot_q[1], vertex: vlist.rsp_key};

  gna_fifo #(
      .Width($bits(request_t)),
      .Depth(RequestDepth)
  ) u_request_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(ctrl.start || halt),
      .push_i (list_valid_q[1] && live),
      .wdata_i(request_in),
      .full_o (unused_request_full),
      .pop_i  (request_pop),
      .rdata_o(request_head),
      .empty_o(request_empty),
      .count_o(request_count)
  );

  // Take the array bases at start, to keep the configuration off the address adds
  always_ff @(posedge clk_i) begin
    if (ctrl.start) begin
      seed_base_q <= ctrl.cfg.seed_list_addr[AddrWidth-1:LineOffsetWidth];
      {row_ptr_high_q, row_ptr_low_q} <= ctrl.cfg.row_ptr_addr[AddrWidth-1:LineOffsetWidth];
      row_ptr_high_carry_q <= ctrl.cfg.row_ptr_addr[AddrWidth-1-:BaseHighWidth] + 1'b1;
    end
  end

  // Add the head vertex's line to the low base only, since the carry of the
  // whole line address did not fit behind the queue's read mux
  assign row_ptr_low_sum = {1'b0, row_ptr_low_q}
      + {1'b0, request_head.vertex[GlobalIdWidth-1:WordIndexWidth]};
  assign row_ptr_line = {
    row_ptr_low_sum[VertexLineWidth] ? row_ptr_high_carry_q : row_ptr_high_q,
    row_ptr_low_sum[VertexLineWidth-1:0]
  };

  // Load the read request register, seed bursts first
  assign req_load = (!req_valid_q || rd.req_ready) && running_q && (seed_issue || !request_empty);
  assign request_pop = req_load && !seed_issue;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctrl.start || halt) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (rd.req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      if (seed_issue) begin
        req_addr_q <= {seed_base_q + line_t'(seed_issue_q), LineOffsetWidth'(0)};
        req_beats_m1_q <= ReqBeatsWidth'(seed_beats - 1'b1);
        req_tag_q <= read_tag_t'(seed_issue_q);
      end else begin
        req_addr_q <= {row_ptr_line, LineOffsetWidth'(0)};
        req_beats_m1_q <= ReqBeatsWidth'(request_head.vertex[WordIndexWidth-1:0] == '1);
        req_tag_q <= {request_head.hop, request_head.slot, request_head.vertex};
      end
    end
  end

  assign rd.req_valid = req_valid_q;
  assign rd.req_addr = req_addr_q;
  assign rd.req_beats_m1 = req_beats_m1_q;
  assign rd.req_tag = req_tag_q;

  // Pick RP[v] and RP[v + 1] from a row-pointer beat. A read of two beats
  // holds RP[v] in the last word of its first beat and RP[v + 1] in the first
  // word of its second.
  assign rsp_word = rd.rsp_tag[WordIndexWidth-1:0];
  assign rsp_split = (rsp_word == '1);
  assign rsp_next_word = rsp_split ? '0 : rsp_word + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctrl.start || halt) begin
      ret_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= rd.rsp_valid && (rsp_hop != '0) && !rd.rsp_err && live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd.rsp_valid) begin
      ret_slot_q <= rd.rsp_tag[TagSlotLsb+:SlotWidth];
      ret_lo_q <= (rd.rsp_beat == '0);
      ret_hi_q <= !rsp_split || (rd.rsp_beat != '0);
      ret_entry_q.high_pad <= '0;
      ret_entry_q.rp_hi <= rd.rsp_data[rsp_next_word*32+:32];
      ret_entry_q.hop <= rsp_hop;
      ret_entry_q.low_pad <= '0;
      ret_entry_q.vertex <= rd.rsp_tag[GlobalIdWidth-1:0];
      ret_entry_q.rp_lo <= rd.rsp_data[rsp_word*32+:32];
    end
  end

  // Row-pointer buffer: the low group holds RP[v] with the hop and ID, the
  // high group RP[v + 1]
  gna_ram_1r1w #(
      .Depth (Slots),
      .Width (SlotEntryWidth),
      .Groups(2)
  ) u_slot_ram (
      .clk_i  (clk_i),
      .we_i   ({ret_valid_q && ret_hi_q, ret_valid_q && ret_lo_q}),
      .waddr_i(ret_slot_q),
      .wdata_i(ret_entry_q),
      .re_i   ({2{head_read}}),
      .raddr_i(head_q),
      .rdata_o(head_entry)
  );

  // A slot stays in use until its item is taken, so that reads outstanding and
  // items waiting for the fetch together never pass the slot count
  assign slot_done = out_pop && (out_head.hop != '0);

  // Read out the head slot once both halves are in and the output has room
  assign head_read = live && seeds_done && lo_valid_q[head_q] && hi_valid_q[head_q] && out_room;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctrl.start || halt) begin
      alloc_q      <= '0;
      head_q       <= '0;
      slots_used_q <= '0;
      lo_valid_q   <= '0;
      hi_valid_q   <= '0;
      head_read_q  <= 1'b0;
    end else begin
      head_read_q <= head_read;

      if (list_take) begin
        alloc_q <= alloc_q + 1'b1;
      end

      if (head_read) begin
        head_q <= head_q + 1'b1;
      end

      if (list_take && !slot_done) begin
        slots_used_q <= slots_used_q + 1'b1;
      end else if (slot_done && !list_take) begin
        slots_used_q <= slots_used_q - 1'b1;
      end

      for (int unsigned s = 0; s < Slots; s++) begin
        if (head_read && (head_q == slot_t'(s))) begin
          lo_valid_q[s] <= 1'b0;
          hi_valid_q[s] <= 1'b0;
        end else if (ret_valid_q && (ret_slot_q == slot_t'(s))) begin
          if (ret_lo_q) begin
            lo_valid_q[s] <= 1'b1;
          end
          if (ret_hi_q) begin
            hi_valid_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  assign unused_pad   = {head_entry.high_pad, head_entry.low_pad};

  // Number the frontier items of each hop from 0
  assign out_position = (head_entry.hop == out_hop_q) ? out_next_q : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctrl.start || halt) begin
      out_hop_q  <= '0;
      out_next_q <= '0;
    end else if (head_read_q) begin
      out_hop_q  <= head_entry.hop;
      out_next_q <= out_position + 1'b1;
    end
  end

  // Output queue, room counted for the item of a slot read in flight
  always_comb begin
    if (head_read_q) begin
      out_in = '{
          hop: head_entry.hop,
          vertex: 32'(head_entry.vertex),
          position: out_position,
          rp_lo: head_entry.rp_lo,
          rp_hi: head_entry.rp_hi
      };
    end else begin
      out_in = '{
          hop: '0,
          vertex: seed_word,
          position: vertex_count_t'({seed_out_line_q, seed_lane_q}),
          rp_lo: '0,
          rp_hi: '0
      };
    end
  end

  assign out_push = (head_read_q && !halt) || seed_push;
  assign out_room = (OutCountWidth'(head_read_q) + out_count) < OutCountWidth'(OutDepth);
  assign out_pop  = front.valid && front.ready;

  gna_fifo #(
      .Width($bits(item_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(ctrl.start || halt),
      .push_i (out_push),
      .wdata_i(out_in),
      .full_o (unused_out_full),
      .pop_i  (out_pop),
      .rdata_o(out_head),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign front.valid = !out_empty && running_q;
  assign front.hop = out_head.hop;
  assign front.vertex = out_head.vertex;
  assign front.position = PositionWidth'(out_head.position);
  assign front.rp_lo = out_head.rp_lo;
  assign front.rp_hi = out_head.rp_hi;

  // The walk ends once every hop is read and presented
  assign complete = running_q && seeds_done && walk_done_q && (slots_used_q == '0)
      && !head_read_q && out_empty && !list_valid_q[1];

endmodule
