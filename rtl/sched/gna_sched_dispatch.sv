// Work unit dispatcher

module gna_sched_dispatch
  import gna_pkg::*;
  import gna_sched_pkg::rec_word_t;
#(
    parameter int unsigned RecSlots = 4,
    localparam int unsigned RecSlotWidth = $clog2(RecSlots),
    localparam int unsigned QueuedWidth = $clog2(AccSlots + 1),
    localparam int unsigned ChunkIndexWidth = $clog2(MaxChunks),
    localparam int unsigned RecAddrWidth = RecSlotWidth + ChunkIndexWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    // Pass settings
    input logic [BlockCountWidth-1:0] blocks_per_row_i,
    input logic [SegmentWidth:0] segments_per_row_i,
    input logic self_en_i,
    // Record slots
    input logic ready_valid_i,
    input logic [RecSlotWidth-1:0] ready_slot_i,
    input logic [RecSlots-1:0] slot_single_i,
    output logic opened_o,
    // Record store read port
    output logic rec_re_o,
    output logic [RecAddrWidth-1:0] rec_raddr_o,
    input rec_word_t rec_rdata_i,
    // Open tiles
    input logic tile_valid_i,
    input logic tile_bank_i,
    input logic [TileWidth-1:0] tile_vertices_i,
    output logic tile_pop_o,
    // Split slot allocation
    input logic split_free_i,
    input logic [SplitSlotWidth-1:0] split_free_slot_i,
    output logic split_alloc_o,
    output logic [2:0] split_planned_o,
    // Work unit open
    output logic open_valid_o,
    input logic open_ready_i,
    output logic [CoreWidth-1:0] open_core_o,
    output logic [AccSlotWidth-1:0] open_slot_o,
    output logic [ExpBeatsWidth-1:0] open_beats_o,
    output logic [2:0] open_blocks_o,
    output logic [SegmentWidth-1:0] open_segment_o,
    output logic [BlocksPerSegment-1:0] open_zero_o,
    output logic [DegreeWidth-1:0] open_degree_o,
    output logic open_split_o,
    output logic [SplitSlotWidth-1:0] open_split_slot_o,
    output logic open_abc_bank_o,
    output abc_addr_t open_abc_addr_o,
    // Accumulator slots released by the cores
    input logic [NumCores-1:0] free_valid_i,
    input logic [NumCores-1:0][AccSlotWidth-1:0] free_slot_i,
    // Opened units toward request issue
    output logic unit_push_o,
    output logic [RecSlotWidth-1:0] unit_rec_slot_o,
    output logic [SegmentWidth-1:0] unit_segment_o,
    output logic unit_split_o,
    output logic [ChunkIndexWidth-1:0] unit_chunk_o,
    output logic unit_last_o,
    output vertex_t unit_vertex_o,
    output logic [DegreeWidth-1:0] unit_degree_o,
    output logic unit_self_o,
    output logic [BlocksPerSegment-1:0] unit_self_blocks_o,
    output coef_t unit_self_coef_o,
    input logic [NumCores-1:0] unit_pop_i,
    // State for idle and checks
    output logic [NumCores-1:0][AccSlots-1:0] acc_busy_o,
    output logic pending_o
);

  // Unit walk over the current record
  logic [RecSlotWidth-1:0] rec_slot;
  logic [SegmentWidth-1:0] segment_q;
  logic [ChunkIndexWidth-1:0] chunk_q;
  logic [TileWidth-1:0] tile_index_q;
  abc_addr_t vertex_base_q;
  abc_addr_t segment_base_q;

  logic last_chunk;
  logic last_segment;
  logic last_unit;
  logic last_of_tile;
  logic generate_unit;
  logic [2:0] last_blocks;

  // Generated unit, with its record word from the store in the same stage
  logic a_valid_q;
  logic [RecSlotWidth-1:0] a_rec_slot_q;
  logic [SegmentWidth-1:0] a_segment_q;
  logic [ChunkIndexWidth-1:0] a_chunk_q;
  logic a_vertex_first_q;
  logic a_last_unit_q;
  logic a_self_q;
  logic [2:0] a_blocks_q;
  logic a_bank_q;
  abc_addr_t a_abc_addr_q;
  logic a_split;
  logic a_split_first;
  logic a_last;
  vertex_t a_vertex;
  logic [BlocksPerSegment-1:0] a_self_blocks;
  coef_t a_self_coef;
  logic [2:0] a_planned;
  logic [ExpBeatsWidth-1:0] a_beats;
  logic [BlocksPerSegment-1:0] a_zero;
  logic [DegreeWidth-1:0] a_degree;
  logic a_take;

  // Units waiting for the open handshake
  localparam int unsigned OpenDepth = 2;
  localparam int unsigned OpenWidth = RecSlotWidth + ChunkIndexWidth + 1 + VertexWidth + 1
      + BlocksPerSegment + CoefWidth + CoreWidth + AccSlotWidth + ExpBeatsWidth + 3 + SegmentWidth
      + BlocksPerSegment + DegreeWidth + 1 + SplitSlotWidth + 1 + AbcAddrWidth;

  logic [OpenWidth-1:0] open_wdata;
  logic [OpenWidth-1:0] open_rdata;
  logic open_full;
  logic open_empty;
  logic [SplitSlotWidth-1:0] split_slot;
  logic [RecSlotWidth-1:0] b_rec_slot;
  logic [ChunkIndexWidth-1:0] b_chunk;
  logic b_last;
  vertex_t b_vertex;
  logic b_self;
  logic [BlocksPerSegment-1:0] b_self_blocks;
  coef_t b_self_coef;
  logic [DegreeWidth-1:0] b_degree;
  logic open_fire;

  // Core choice
  logic [NumCores-1:0][AccSlots-1:0] busy_q;
  logic [CoreWidth-1:0] next_core_q;
  logic [CoreWidth-1:0] vertex_core_q;
  logic [SplitSlotWidth-1:0] split_slot_q;
  logic [NumCores-1:0][QueuedWidth-1:0] queued_q;
  logic [NumCores-1:0] core_free;
  logic any_core;
  logic [CoreWidth-1:0] any_core_index;
  logic core_ok;
  logic [CoreWidth-1:0] core;
  logic [AccSlotWidth-1:0] acc_slot;
  logic split_ok;

  assign rec_slot = ready_slot_i;
  // Chunk 0 is last for a whole record or a single chunk. A later chunk follows a unit of the
  // same record, whose word the store still holds.
  assign last_chunk = (chunk_q == '0) ? slot_single_i[rec_slot]
      : (3'(chunk_q) == rec_rdata_i.head.chunks - 3'd1);
  assign last_segment = ((SegmentWidth + 1)'(segment_q) == segments_per_row_i - 1'b1);
  assign last_unit = last_chunk && last_segment;
  assign last_of_tile = (tile_index_q == tile_vertices_i - 1'b1);
  assign last_blocks = (blocks_per_row_i[1:0] == 2'd0) ? 3'd4 : {1'b0, blocks_per_row_i[1:0]};
  assign generate_unit = ready_valid_i && tile_valid_i && (!a_valid_q || a_take);

  // Read the unit's chunk word. A whole record walks chunk 0 alone.
  assign rec_re_o = generate_unit;
  assign rec_raddr_o = {rec_slot, chunk_q};

  // Walk chunks, segments, vertices and tiles
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      segment_q <= '0;
      chunk_q <= '0;
      tile_index_q <= '0;
      vertex_base_q <= '0;
      segment_base_q <= '0;
    end else if (generate_unit) begin
      if (!last_chunk) begin
        chunk_q <= chunk_q + 1'b1;
      end else begin
        chunk_q <= '0;
        if (!last_segment) begin
          segment_q <= segment_q + 1'b1;
          segment_base_q <= segment_base_q + abc_addr_t'(BlocksPerSegment);
        end else begin
          segment_q <= '0;
          if (last_of_tile) begin
            tile_index_q   <= '0;
            vertex_base_q  <= '0;
            segment_base_q <= '0;
          end else begin
            tile_index_q   <= tile_index_q + 1'b1;
            vertex_base_q  <= vertex_base_q + abc_addr_t'(blocks_per_row_i);
            segment_base_q <= vertex_base_q + abc_addr_t'(blocks_per_row_i);
          end
        end
      end
    end
  end

  assign opened_o   = generate_unit && last_unit;
  assign tile_pop_o = generate_unit && last_unit && last_of_tile;

  // Generated unit register
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      a_valid_q <= 1'b0;
    end else if (generate_unit) begin
      a_valid_q <= 1'b1;
    end else if (a_take) begin
      a_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (generate_unit) begin
      a_rec_slot_q <= rec_slot;
      a_segment_q <= segment_q;
      a_chunk_q <= chunk_q;
      a_vertex_first_q <= (segment_q == '0) && (chunk_q == '0);
      a_last_unit_q <= last_unit;
      a_self_q <= self_en_i && (chunk_q == '0);
      a_blocks_q <= last_segment ? last_blocks : 3'(BlocksPerSegment);
      a_bank_q <= tile_bank_i;
      a_abc_addr_q <= segment_base_q;
    end
  end

  // Fields of the record word, which the store holds until the next read
  assign a_split = rec_rdata_i.head.disperse;
  assign a_split_first = a_split && (a_chunk_q == '0);
  assign a_last = a_last_unit_q && (rec_rdata_i.head.degree != '0);
  assign a_vertex = rec_rdata_i.head.vertex;
  assign a_self_blocks = rec_rdata_i.head.self_bitmap[BlocksPerSegment*a_segment_q+:BlocksPerSegment];
  assign a_self_coef = rec_rdata_i.head.self_coef;
  assign a_planned = rec_rdata_i.head.chunks;
  assign a_beats = rec_rdata_i.counts[a_segment_q].beats;
  assign a_zero = rec_rdata_i.counts[a_segment_q].zero;
  assign a_degree = rec_rdata_i.head.degree;

  // Pick the next core with a free accumulator slot, in turn
  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      core_free[c] = !(&busy_q[c]) && (queued_q[c] < QueuedWidth'(AccSlots));
    end
    any_core = 1'b0;
    any_core_index = '0;
    for (int i = NumCores - 1; i >= 0; i--) begin
      if (core_free[CoreWidth'(next_core_q+CoreWidth'(i))]) begin
        any_core = 1'b1;
        any_core_index = CoreWidth'(next_core_q + CoreWidth'(i));
      end
    end
  end

  // Later segments of a whole vertex stay on the vertex's core
  assign core = (a_split || a_vertex_first_q) ? any_core_index : vertex_core_q;
  assign core_ok = (a_split || a_vertex_first_q) ? any_core : core_free[vertex_core_q];

  always_comb begin
    acc_slot = '0;
    for (int i = AccSlots - 1; i >= 0; i--) begin
      if (!busy_q[core][i]) begin
        acc_slot = AccSlotWidth'(i);
      end
    end
  end

  assign split_ok = !a_split_first || split_free_i;
  assign a_take = a_valid_q && !open_full && core_ok && split_ok;
  assign split_alloc_o = a_take && a_split_first;
  assign split_planned_o = a_planned;

  // Reserve the accumulator slot when the unit is chosen
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      busy_q <= '0;
      next_core_q <= '0;
      vertex_core_q <= '0;
      split_slot_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        for (int i = 0; i < AccSlots; i++) begin
          if (a_take && (core == CoreWidth'(c)) && (acc_slot == AccSlotWidth'(i))) begin
            busy_q[c][i] <= 1'b1;
          end else if (free_valid_i[c] && (free_slot_i[c] == AccSlotWidth'(i))) begin
            busy_q[c][i] <= 1'b0;
          end
        end
      end
      if (a_take && (a_split || a_vertex_first_q)) begin
        next_core_q   <= core + 1'b1;
        vertex_core_q <= core;
      end
      if (split_alloc_o) begin
        split_slot_q <= split_free_slot_i;
      end
    end
  end

  // Count each core's units from the choice until their last request. A unit without beats frees
  // its slot at once and may still wait for issue, so the slot count alone does not bound the
  // core's unit queue.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      queued_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        queued_q[c] <= queued_q[c] + QueuedWidth'(a_take && (core == CoreWidth'(c)))
            - QueuedWidth'(unit_pop_i[c]);
      end
    end
  end

  // Queue the chosen unit for its open handshake
  assign split_slot = a_split_first ? split_free_slot_i : split_slot_q;
  assign open_wdata = {
    a_rec_slot_q,
    a_chunk_q,
    a_last,
    a_vertex,
    a_self_q,
    a_self_blocks,
    a_self_coef,
    core,
    acc_slot,
    a_beats,
    a_blocks_q,
    a_segment_q,
    a_zero,
    a_degree,
    a_split,
    split_slot,
    a_bank_q,
    a_abc_addr_q
  };

  gna_fifo #(
      .Width(OpenWidth),
      .Depth(OpenDepth)
  ) u_open_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (a_take),
      .wdata_i(open_wdata),
      .full_o (open_full),
      .pop_i  (open_fire),
      .rdata_o(open_rdata),
      .empty_o(open_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {
    b_rec_slot,
    b_chunk,
    b_last,
    b_vertex,
    b_self,
    b_self_blocks,
    b_self_coef,
    open_core_o,
    open_slot_o,
    open_beats_o,
    open_blocks_o,
    open_segment_o,
    open_zero_o,
    b_degree,
    open_split_o,
    open_split_slot_o,
    open_abc_bank_o,
    open_abc_addr_o
  } = open_rdata;
  assign open_degree_o = b_degree;

  // Valid drops at once on stop; the state is cleared on the next edge
  assign open_valid_o = !open_empty && !flush_i;
  assign open_fire = open_valid_o && open_ready_i;

  // Hand the opened unit to request issue
  assign unit_push_o = open_fire;
  assign unit_rec_slot_o = b_rec_slot;
  assign unit_segment_o = open_segment_o;
  assign unit_split_o = open_split_o;
  assign unit_chunk_o = b_chunk;
  assign unit_last_o = b_last;
  assign unit_vertex_o = b_vertex;
  assign unit_degree_o = b_degree;
  assign unit_self_o = b_self;
  assign unit_self_blocks_o = b_self_blocks;
  assign unit_self_coef_o = b_self_coef;

  assign acc_busy_o = busy_q;
  assign pending_o = a_valid_q || !open_empty;

endmodule
