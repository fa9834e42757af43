// Column index and edge weight fetch

module gna_edge_fetch
  import gna_pkg::*;
#(
    parameter  int unsigned RobDepth      = 256,
    parameter  int unsigned StreamDepth   = 64,
    localparam int unsigned RobPtrWidth   = $clog2(RobDepth) + 1,
    localparam int unsigned SlotWidth     = $clog2(StreamDepth),
    localparam int unsigned WordAddrWidth = AddrWidth - 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            halt_i,
    input  addr_t                           col_idx_addr_i,
    input  addr_t                           edge_weight_addr_i,
    input  logic        [WordAddrWidth-1:0] bitmap_base_i,
    input  logic                            weight_en_i,
    input  vertex_t                         vertex_count_i,
    // Sampled items
    input  logic                            item_valid_i,
    output logic                            item_ready_o,
    input  logic                            item_head_i,
    input  logic                            item_last_i,
    input  vertex_t                         item_vertex_i,
    input  logic        [  DegreeWidth-1:0] item_count_i,
    input  logic        [             31:0] item_position_i,
    // Read requests
    output logic                            index_req_valid_o,
    input  logic                            index_req_ready_i,
    output addr_t                           index_req_addr_o,
    output logic        [ReqBeatsWidth-1:0] index_req_beats_m1_o,
    output logic        [    SlotWidth-1:0] index_req_slot_o,
    output logic                            weight_req_valid_o,
    input  logic                            weight_req_ready_i,
    output addr_t                           weight_req_addr_o,
    output logic        [ReqBeatsWidth-1:0] weight_req_beats_m1_o,
    output logic        [    SlotWidth-1:0] weight_req_slot_o,
    // Read responses
    input  logic                            index_rsp_valid_i,
    input  logic                            weight_rsp_valid_i,
    input  logic        [    SlotWidth-1:0] index_rsp_slot_i,
    input  logic        [    SlotWidth-1:0] weight_rsp_slot_i,
    input  beat_t                           rsp_data_i,
    output logic                            index_rsp_expected_o,
    output logic                            weight_rsp_expected_o,
    // Reorder buffer occupancy
    input  logic        [  RobPtrWidth-1:0] retire_ptr_i,
    // Resolved items to the bitmap lookup
    input  logic                            move_i,
    output logic                            lookup_valid_o,
    output logic                            lookup_head_o,
    output logic                            lookup_last_o,
    output logic        [  DegreeWidth-1:0] lookup_count_o,
    output vertex_t                         lookup_vertex_o,
    output logic signed [              7:0] lookup_weight_o,
    output logic                            lookup_error_o,
    output addr_t                           lookup_error_addr_o,
    output logic        [WordAddrWidth-1:0] lookup_word_addr_o,
    output logic                            busy_o
);

  localparam int unsigned RobAddrWidth = RobPtrWidth - 1;

  typedef struct packed {
    logic                   head;
    logic                   last;
    logic [DegreeWidth-1:0] count;
    logic [31:0]            key;
    logic [SlotWidth-1:0]   index_slot;
    logic [3:0]             index_word;
    logic [SlotWidth-1:0]   weight_slot;
    logic [5:0]             weight_byte;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);
  localparam int unsigned LowWidth = AddrWidth / 2;
  localparam int unsigned ItemWidth = 2 + DegreeWidth + VertexWidth + 32 + 2 * (LowWidth + 1);
  localparam int unsigned ItemDepth = 2;
  localparam int unsigned WordLowWidth = 16;
  localparam int unsigned WordHighWidth = WordAddrWidth - WordLowWidth;

  // Item queue
  logic item_full;
  logic item_empty;
  logic [1:0] unused_item_count;
  logic queue_valid;
  logic queue_head;
  logic queue_last;
  logic [DegreeWidth-1:0] queue_count;
  vertex_t queue_vertex;
  logic [31:0] queue_position;
  logic [LowWidth:0] item_index_low;
  logic [LowWidth:0] item_weight_low;
  logic [LowWidth:0] queue_index_low;
  logic [LowWidth:0] queue_weight_low;

  // Address stage
  logic a_valid_q;
  logic a_head_q;
  logic a_last_q;
  logic [DegreeWidth-1:0] a_count_q;
  logic [31:0] a_key_q;
  logic [AddrWidth-1:2] a_index_addr_q;
  addr_t a_weight_addr_q;
  logic a_load;

  // Allocation
  logic [RobPtrWidth-1:0] alloc_ptr_q;
  logic rob_room;
  logic index_use;
  logic weight_use;
  logic index_ready;
  logic weight_ready;
  logic [SlotWidth-1:0] index_slot;
  logic [SlotWidth-1:0] weight_slot;
  logic fire;
  entry_t write_entry;
  logic index_busy;
  logic weight_busy;

  // Resolve pipeline
  logic [RobPtrWidth-1:0] resolve_ptr_q;
  logic r0_valid_q;
  entry_t r0_entry;
  logic r0_load;
  logic r1_take;
  logic r1_valid_q;
  entry_t r1_entry;
  logic r1_ready;
  logic r1_fire;
  logic index_filled;
  logic weight_filled;
  beat_t index_data;
  beat_t weight_data;
  logic r2_valid_q;
  logic r2_head_q;
  logic r2_last_q;
  logic [DegreeWidth-1:0] r2_count_q;
  logic [31:0] r2_key_q;
  logic [3:0] r2_word_q;
  logic [5:0] r2_byte_q;
  logic r3_valid_q;
  logic r3_head_q;
  logic r3_last_q;
  logic [DegreeWidth-1:0] r3_count_q;
  vertex_t r3_vertex_q;
  logic [LowWidth:0] r3_error_low_q;
  logic [AddrWidth-LowWidth-1:0] r3_error_high_q;
  addr_t position_offset;
  logic [WordLowWidth:0] word_low;
  logic [WordHighWidth-1:0] word_high_zero;
  logic [WordHighWidth-1:0] word_high_one;
  logic signed [7:0] r3_weight_q;

  // Add the address halves on either side of the queue
  assign item_index_low = col_idx_addr_i[LowWidth+1:2]
      + (LowWidth + 1)'(item_position_i[LowWidth-1:0]);
  assign item_weight_low = edge_weight_addr_i[LowWidth-1:0]
      + (LowWidth + 1)'(item_position_i[LowWidth-1:0]);

  // Queue the items so that the allocator's stall does not reach the sampler pipeline
  gna_fifo #(
      .Width(ItemWidth),
      .Depth(ItemDepth)
  ) u_item_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(clear_i),
      .push_i(item_valid_i && !item_full),
      .wdata_i({
        item_head_i,
        item_last_i,
        item_count_i,
        item_vertex_i,
        item_position_i,
        item_index_low,
        item_weight_low
      }),
      .full_o(item_full),
      .pop_i(a_load && queue_valid),
      .rdata_o({
        queue_head,
        queue_last,
        queue_count,
        queue_vertex,
        queue_position,
        queue_index_low,
        queue_weight_low
      }),
      .empty_o(item_empty),
      .count_o(unused_item_count)
  );

  assign item_ready_o = !item_full;
  assign queue_valid = !item_empty;
  assign a_load = !a_valid_q || fire;

  // Form the index and weight addresses
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      a_valid_q <= 1'b0;
    end else if (a_load) begin
      a_valid_q <= queue_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_load && queue_valid) begin
      a_head_q <= queue_head;
      a_last_q <= queue_last;
      a_count_q <= queue_count;
      a_key_q <= queue_head ? queue_vertex : queue_position;
      a_index_addr_q <= {
        col_idx_addr_i[AddrWidth-1:LowWidth+2]
            + (AddrWidth - LowWidth - 2)'(queue_position[31:LowWidth])
            + (AddrWidth - LowWidth - 2)'(queue_index_low[LowWidth]),
        queue_index_low[LowWidth-1:0]
      };
      a_weight_addr_q <= {
        edge_weight_addr_i[AddrWidth-1:LowWidth]
            + (AddrWidth - LowWidth)'(queue_position[31:LowWidth])
            + (AddrWidth - LowWidth)'(queue_weight_low[LowWidth]),
        queue_weight_low[LowWidth-1:0]
      };
    end
  end

  // Allocate beat slots and a reorder-buffer entry
  assign rob_room = (alloc_ptr_q - retire_ptr_i) != RobPtrWidth'(RobDepth);
  assign index_use = a_valid_q && !a_head_q;
  assign weight_use = a_valid_q && !a_head_q && weight_en_i;
  assign fire = a_valid_q && rob_room && index_ready && weight_ready && !halt_i;

  gna_edge_stream #(
      .Depth(StreamDepth)
  ) u_index (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .use_i         (index_use),
      .beat_i        (a_index_addr_q[AddrWidth-1:6]),
      .ready_o       (index_ready),
      .slot_o        (index_slot),
      .fire_i        (fire),
      .req_valid_o   (index_req_valid_o),
      .req_ready_i   (index_req_ready_i),
      .req_addr_o    (index_req_addr_o),
      .req_beats_m1_o(index_req_beats_m1_o),
      .req_slot_o    (index_req_slot_o),
      .rsp_valid_i   (index_rsp_valid_i),
      .rsp_slot_i    (index_rsp_slot_i),
      .rsp_data_i    (rsp_data_i),
      .rsp_expected_o(index_rsp_expected_o),
      .query_slot_i  (r1_entry.index_slot),
      .query_filled_o(index_filled),
      .read_i        (r1_fire && !r1_entry.head),
      .read_slot_i   (r1_entry.index_slot),
      .read_data_o   (index_data),
      .busy_o        (index_busy)
  );

  gna_edge_stream #(
      .Depth(StreamDepth)
  ) u_weight (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .use_i         (weight_use),
      .beat_i        (a_weight_addr_q[AddrWidth-1:6]),
      .ready_o       (weight_ready),
      .slot_o        (weight_slot),
      .fire_i        (fire),
      .req_valid_o   (weight_req_valid_o),
      .req_ready_i   (weight_req_ready_i),
      .req_addr_o    (weight_req_addr_o),
      .req_beats_m1_o(weight_req_beats_m1_o),
      .req_slot_o    (weight_req_slot_o),
      .rsp_valid_i   (weight_rsp_valid_i),
      .rsp_slot_i    (weight_rsp_slot_i),
      .rsp_data_i    (rsp_data_i),
      .rsp_expected_o(weight_rsp_expected_o),
      .query_slot_i  (r1_entry.weight_slot),
      .query_filled_o(weight_filled),
      .read_i        (r1_fire && !r1_entry.head && weight_en_i),
      .read_slot_i   (r1_entry.weight_slot),
      .read_data_o   (weight_data),
      .busy_o        (weight_busy)
  );

  assign write_entry = '{
          head: a_head_q,
          last: a_last_q,
          count: a_count_q,
          key: a_key_q,
          index_slot: index_slot,
          index_word: a_index_addr_q[5:2],
          weight_slot: weight_slot,
          weight_byte: a_weight_addr_q[5:0]
      };

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      alloc_ptr_q <= '0;
    end else if (fire) begin
      alloc_ptr_q <= alloc_ptr_q + 1'b1;
    end
  end

  gna_ram_1r1w #(
      .Depth(RobDepth),
      .Width(EntryWidth)
  ) u_entries (
      .clk_i  (clk_i),
      .we_i   (fire),
      .waddr_i(alloc_ptr_q[RobAddrWidth-1:0]),
      .wdata_i(write_entry),
      .re_i   (r0_load),
      .raddr_i(resolve_ptr_q[RobAddrWidth-1:0]),
      .rdata_o(r0_entry)
  );

  // Copy the head entry out of the RAM so that its checks start from registers
  assign r1_take = r0_valid_q && (!r1_valid_q || r1_fire);
  assign r0_load = (!r0_valid_q || r1_take) && (resolve_ptr_q != alloc_ptr_q) && !halt_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      resolve_ptr_q <= '0;
      r0_valid_q    <= 1'b0;
      r1_valid_q    <= 1'b0;
    end else begin
      if (r0_load) begin
        resolve_ptr_q <= resolve_ptr_q + 1'b1;
        r0_valid_q    <= 1'b1;
      end else if (r1_take) begin
        r0_valid_q <= 1'b0;
      end
      if (r1_take) begin
        r1_valid_q <= 1'b1;
      end else if (r1_fire) begin
        r1_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r1_take) begin
      r1_entry <= r0_entry;
    end
  end

  // Wait at the head entry for its index and weight beats
  assign r1_ready = r1_entry.head || (index_filled && (weight_filled || !weight_en_i));
  assign r1_fire  = r1_valid_q && r1_ready && move_i && !halt_i;

  // Read the beats
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
    end else if (move_i) begin
      r2_valid_q <= r1_fire;
      r3_valid_q <= r2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_i) begin
      r2_head_q  <= r1_entry.head;
      r2_last_q  <= r1_entry.last;
      r2_count_q <= r1_entry.count;
      r2_key_q   <= r1_entry.key;
      r2_word_q  <= r1_entry.index_word;
      r2_byte_q  <= r1_entry.weight_byte;
    end
  end

  // Pick the index word and the weight byte, and add the lower half of the index address
  assign position_offset = AddrWidth'({r2_key_q, 2'b00});

  always_ff @(posedge clk_i) begin
    if (move_i) begin
      r3_head_q <= r2_head_q;
      r3_last_q <= r2_last_q;
      r3_count_q <= r2_count_q;
      r3_error_low_q <= col_idx_addr_i[LowWidth-1:0]
          + (LowWidth + 1)'(position_offset[LowWidth-1:0]);
      r3_error_high_q <= position_offset[AddrWidth-1:LowWidth];
      r3_vertex_q <= r2_head_q ? r2_key_q : index_data[32*r2_word_q+:32];
      if (r2_head_q) begin
        r3_weight_q <= 8'sd0;
      end else if (weight_en_i) begin
        r3_weight_q <= weight_data[8*r2_byte_q+:8];
      end else begin
        r3_weight_q <= 8'sd1;
      end
    end
  end

  // Check the index and form the bitmap word address
  assign lookup_valid_o = r3_valid_q;
  assign lookup_head_o = r3_head_q;
  assign lookup_last_o = r3_last_q;
  assign lookup_count_o = r3_count_q;
  assign lookup_vertex_o = r3_vertex_q;
  assign lookup_weight_o = r3_weight_q;
  assign lookup_error_o = !r3_head_q && (r3_vertex_q >= vertex_count_i);
  assign lookup_error_addr_o = {
    col_idx_addr_i[AddrWidth-1:LowWidth] + r3_error_high_q
        + (AddrWidth - LowWidth)'(r3_error_low_q[LowWidth]),
    r3_error_low_q[LowWidth-1:0]
  };

  // Add the halves of the bitmap word address apart and pick the upper half by the lower
  // carry, as one ripple chain of 37 bits does not fit in the cycle
  assign word_low = {1'b0, bitmap_base_i[WordLowWidth-1:0]} + {1'b0, r3_vertex_q[WordLowWidth-1:0]};
  assign word_high_zero = bitmap_base_i[WordAddrWidth-1:WordLowWidth]
      + WordHighWidth'(r3_vertex_q[31:WordLowWidth]);
  assign word_high_one = bitmap_base_i[WordAddrWidth-1:WordLowWidth]
      + WordHighWidth'(r3_vertex_q[31:WordLowWidth]) + WordHighWidth'(1);
  assign lookup_word_addr_o = {
    word_low[WordLowWidth] ? word_high_one : word_high_zero, word_low[WordLowWidth-1:0]
  };

  assign busy_o = !item_empty || a_valid_q || (resolve_ptr_q != alloc_ptr_q) || r0_valid_q ||
      r1_valid_q || r2_valid_q ||
      r3_valid_q || index_busy || weight_busy;

endmodule
