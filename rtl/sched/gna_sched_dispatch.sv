// Work unit dispatcher

module gna_sched_dispatch
  import gna_pkg::*;
#(
    parameter int unsigned RecSlots = 4,
    parameter int unsigned ChunkBeatsWidth = 6,
    localparam int unsigned RecSlotWidth = $clog2(RecSlots),
    localparam int unsigned QueuedWidth = $clog2(AccSlots + 1),
    localparam int unsigned ChunkIndexWidth = $clog2(MaxChunks)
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
    input vertex_t [RecSlots-1:0] slot_vertex_i,
    input bitmap_t [RecSlots-1:0] slot_self_bitmap_i,
    input coef_t [RecSlots-1:0] slot_self_coef_i,
    input logic [RecSlots-1:0][DegreeWidth-1:0] slot_degree_i,
    input logic [RecSlots-1:0] slot_disperse_i,
    input logic [RecSlots-1:0][2:0] slot_chunks_i,
    input logic [RecSlots-1:0][MaxChunks-1:0][MaxSegments-1:0][ChunkBeatsWidth-1:0] slot_beats_i,
    input logic [RecSlots-1:0][MaxChunks-1:0][MaxSegments-1:0][BlocksPerSegment-1:0] slot_zero_i,
    output logic opened_o,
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

  logic disperse;
  logic last_chunk;
  logic last_segment;
  logic last_unit;
  logic last_of_tile;
  logic generate_unit;
  logic [2:0] last_blocks;
  logic [ExpBeatsWidth-1:0] whole_beats;
  logic [BlocksPerSegment-1:0] whole_zero;

  // Generated unit
  logic a_valid_q;
  logic [RecSlotWidth-1:0] a_rec_slot_q;
  logic [SegmentWidth-1:0] a_segment_q;
  logic [ChunkIndexWidth-1:0] a_chunk_q;
  logic a_split_q;
  logic a_split_first_q;
  logic a_vertex_first_q;
  logic a_last_q;
  vertex_t a_vertex_q;
  logic a_self_q;
  logic [BlocksPerSegment-1:0] a_self_blocks_q;
  coef_t a_self_coef_q;
  logic [2:0] a_planned_q;
  logic [ExpBeatsWidth-1:0] a_beats_q;
  logic [BlocksPerSegment-1:0] a_zero_q;
  logic [2:0] a_blocks_q;
  logic [DegreeWidth-1:0] a_degree_q;
  logic a_bank_q;
  abc_addr_t a_abc_addr_q;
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
  assign disperse = slot_disperse_i[rec_slot];
  assign last_chunk = !disperse || (3'(chunk_q) == slot_chunks_i[rec_slot] - 3'd1);
  assign last_segment = ((SegmentWidth + 1)'(segment_q) == segments_per_row_i - 1'b1);
  assign last_unit = last_chunk && last_segment;
  assign last_of_tile = (tile_index_q == tile_vertices_i - 1'b1);
  assign last_blocks = (blocks_per_row_i[1:0] == 2'd0) ? 3'd4 : {1'b0, blocks_per_row_i[1:0]};
  assign generate_unit = ready_valid_i && tile_valid_i && (!a_valid_q || a_take);

  // Sum the chunk counts for a whole vertex
  always_comb begin
    whole_beats = '0;
    whole_zero  = '0;
    for (int k = 0; k < MaxChunks; k++) begin
      whole_beats += ExpBeatsWidth'(slot_beats_i[rec_slot][k][segment_q]);
      whole_zero |= slot_zero_i[rec_slot][k][segment_q];
    end
  end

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
      a_split_q <= disperse;
      a_split_first_q <= disperse && (chunk_q == '0);
      a_vertex_first_q <= (segment_q == '0) && (chunk_q == '0);
      a_last_q <= last_unit && (slot_degree_i[rec_slot] != '0);
      a_vertex_q <= slot_vertex_i[rec_slot];
      a_self_q <= self_en_i && (chunk_q == '0);
      a_self_blocks_q <= slot_self_bitmap_i[rec_slot][BlocksPerSegment*segment_q+:BlocksPerSegment];
      a_self_coef_q <= slot_self_coef_i[rec_slot];
      a_planned_q <= slot_chunks_i[rec_slot];
      a_beats_q <= disperse ? ExpBeatsWidth'(slot_beats_i[rec_slot][chunk_q][segment_q])
                            : whole_beats;
      a_zero_q <= disperse ? slot_zero_i[rec_slot][chunk_q][segment_q] : whole_zero;
      a_blocks_q <= last_segment ? last_blocks : 3'(BlocksPerSegment);
      a_degree_q <= slot_degree_i[rec_slot];
      a_bank_q <= tile_bank_i;
      a_abc_addr_q <= segment_base_q;
    end
  end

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
  assign core = (a_split_q || a_vertex_first_q) ? any_core_index : vertex_core_q;
  assign core_ok = (a_split_q || a_vertex_first_q) ? any_core : core_free[vertex_core_q];

  always_comb begin
    acc_slot = '0;
    for (int i = AccSlots - 1; i >= 0; i--) begin
      if (!busy_q[core][i]) begin
        acc_slot = AccSlotWidth'(i);
      end
    end
  end

  assign split_ok = !a_split_first_q || split_free_i;
  assign a_take = a_valid_q && !open_full && core_ok && split_ok;
  assign split_alloc_o = a_take && a_split_first_q;
  assign split_planned_o = a_planned_q;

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
      if (a_take && (a_split_q || a_vertex_first_q)) begin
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
  assign split_slot = a_split_first_q ? split_free_slot_i : split_slot_q;
  assign open_wdata = {
    a_rec_slot_q,
    a_chunk_q,
    a_last_q,
    a_vertex_q,
    a_self_q,
    a_self_blocks_q,
    a_self_coef_q,
    core,
    acc_slot,
    a_beats_q,
    a_blocks_q,
    a_segment_q,
    a_zero_q,
    a_degree_q,
    a_split_q,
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
