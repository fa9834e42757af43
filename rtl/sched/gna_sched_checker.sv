// Scheduler checks

module gna_sched_checker
  import gna_pkg::*;
  import gna_sched_pkg::*;
(
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  flush_i,
    input bitmap_t                                               row_mask_i,
    input logic                                                  pass_start_i,
    input vertex_t                                               first_i,
    // Records
    input logic                                                  rec_valid_i,
    input logic                                                  rec_ready_i,
    input logic                                                  rec_head_i,
    input vertex_t                                               rec_vertex_i,
    // Record store
    input logic                                                  store_we_i,
    input logic         [    RecAddrWidth-1:0]                   store_waddr_i,
    input rec_word_t                                             store_wdata_i,
    input logic                                                  store_re_i,
    input logic         [    RecAddrWidth-1:0]                   store_raddr_i,
    input rec_word_t                                             store_rdata_i,
    input logic                                                  count_re_i,
    input logic                                                  count_base_valid_i,
    input logic                                                  count_base_forwarded_i,
    input chunk_count_t                                          count_base_i,
    // Gather requests
    input logic                                                  greq_valid_i,
    input logic                                                  greq_ready_i,
    input logic         [       CoreWidth-1:0]                   greq_core_i,
    input logic         [    AccSlotWidth-1:0]                   greq_slot_i,
    input vertex_t                                               greq_source_i,
    input logic         [    SegmentWidth-1:0]                   greq_segment_i,
    input logic         [BlocksPerSegment-1:0]                   greq_mask_i,
    input coef_t                                                 greq_coef_i,
    // Work units
    input logic                                                  open_valid_i,
    input logic                                                  open_ready_i,
    input logic         [       CoreWidth-1:0]                   open_core_i,
    input logic         [    AccSlotWidth-1:0]                   open_slot_i,
    input logic         [   ExpBeatsWidth-1:0]                   open_beats_i,
    input logic         [                 2:0]                   open_blocks_i,
    input logic         [    SegmentWidth-1:0]                   open_segment_i,
    input logic                                                  open_split_i,
    input logic         [  SplitSlotWidth-1:0]                   open_split_slot_i,
    input abc_addr_t                                             open_abc_addr_i,
    input logic         [        NumCores-1:0]                   free_valid_i,
    input logic         [        NumCores-1:0][AccSlotWidth-1:0] free_slot_i,
    // Split slots
    input logic                                                  retire_valid_i,
    input logic         [  SplitSlotWidth-1:0]                   retire_slot_i,
    input logic                                                  final_valid_i,
    input logic                                                  final_ready_i,
    input logic         [  SplitSlotWidth-1:0]                   final_slot_i,
    input logic                                                  split_alloc_i,
    input logic         [  SplitSlotWidth-1:0]                   split_free_slot_i,
    input logic         [      SplitSlots-1:0]                   split_allocated_i,
    input logic         [      SplitSlots-1:0][             2:0] split_planned_i,
    input logic         [      SplitSlots-1:0][             2:0] split_retired_i,
    // Tiles
    input logic                                                  tile_open_valid_i,
    input logic                                                  tile_open_ready_i,
    input vertex_t                                               tile_open_first_i,
    input logic         [       TileWidth-1:0]                   tile_open_vertices_i
);

  logic open_fire;
  logic final_fire;
  logic [NumCores-1:0][AccSlots-1:0] opened_q;
  logic [SplitSlots-1:0] finalized_q;
  logic retired_in_range;
  logic [BlocksPerSegment-1:0] row_blocks;
  vertex_t next_vertex_q;
  rec_word_t shadow_q[RecDepth];
  logic [RecDepth-1:0] written_q;
  logic read_q;
  logic read_seen_q;
  logic [RecAddrWidth-1:0] read_addr_q;

  assign open_fire  = open_valid_i && open_ready_i;
  assign final_fire = final_valid_i && final_ready_i;
  assign row_blocks = row_mask_i[BlocksPerSegment*greq_segment_i+:BlocksPerSegment];

  // Track opened accumulator slots and finalized split slots
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      opened_q <= '0;
      finalized_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        for (int i = 0; i < AccSlots; i++) begin
          if (open_fire && (open_core_i == CoreWidth'(c)) && (open_slot_i == AccSlotWidth'(i))) begin
            opened_q[c][i] <= 1'b1;
          end else if (free_valid_i[c] && (free_slot_i[c] == AccSlotWidth'(i))) begin
            opened_q[c][i] <= 1'b0;
          end
        end
      end
      for (int i = 0; i < SplitSlots; i++) begin
        if (split_alloc_i && (split_free_slot_i == SplitSlotWidth'(i))) begin
          finalized_q[i] <= 1'b0;
        end else if (final_fire && (final_slot_i == SplitSlotWidth'(i))) begin
          finalized_q[i] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    retired_in_range = 1'b1;
    for (int i = 0; i < SplitSlots; i++) begin
      if (split_allocated_i[i] && (split_retired_i[i] > split_planned_i[i])) begin
        retired_in_range = 1'b0;
      end
    end
  end

  // Follow the vertex order of the pass
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_vertex_q <= '0;
    end else if (pass_start_i) begin
      next_vertex_q <= first_i;
    end else if (rec_valid_i && rec_ready_i && rec_head_i) begin
      next_vertex_q <= next_vertex_q + 1'b1;
    end
  end

  // Keep the last word written to each entry of the record store
  always_ff @(posedge clk_i) begin
    if (store_we_i) begin
      shadow_q[store_waddr_i] <= store_wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q <= '0;
      read_q <= 1'b0;
      read_seen_q <= 1'b0;
    end else begin
      if (store_re_i) begin
        read_seen_q <= 1'b1;
      end
      if (store_we_i) begin
        written_q[store_waddr_i] <= 1'b1;
      end
      read_q <= store_re_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_re_i) begin
      read_addr_q <= store_raddr_i;
    end
  end

  // Record store
  record_read_current :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      read_q |-> written_q[read_addr_q] && (store_rdata_i == shadow_q[read_addr_q]))
  else $error("gna_sched: dispatcher read a record word other than the last one written");

  // A later chunk decides its walk from the word of the unit before it
  record_held_word :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      store_re_i && (store_raddr_i[ChunkIndexWidth-1:0] != '0) |-> read_seen_q
      && (read_addr_q == store_raddr_i - 1'b1) && (store_rdata_i == shadow_q[read_addr_q]))
  else $error("gna_sched: dispatcher walked a chunk on a word of another unit");

  count_base_current :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      count_base_valid_i |-> written_q[store_waddr_i]
      && (count_base_i == shadow_q[store_waddr_i].counts))
  else $error("gna_sched: intake added to counts other than the last ones written");

  // Counts that start from zero need no read of the count copy
  count_read_used :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      count_re_i |=> count_base_valid_i)
  else $error("gna_sched: count copy read for an edge that starts from zero");

  count_base_forwarded :
  cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      count_base_valid_i && count_base_forwarded_i);

  // Records
  record_in_order :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      rec_valid_i && rec_ready_i && rec_head_i |-> (rec_vertex_i == next_vertex_q))
  else $error("gna_sched: record out of vertex order");

  // Split slot table
  retired_le_planned :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i) retired_in_range)
  else $error("gna_sched: retired chunks exceed planned chunks");

  retire_allocated :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      retire_valid_i |-> split_allocated_i[retire_slot_i])
  else $error("gna_sched: retire for a free split slot");

  final_complete :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      final_valid_i |-> split_allocated_i[final_slot_i]
      && (split_retired_i[final_slot_i] == split_planned_i[final_slot_i]))
  else $error("gna_sched: final before every chunk retired");

  final_once :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      final_valid_i |-> !finalized_q[final_slot_i])
  else $error("gna_sched: split slot finalized twice");

  alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      split_alloc_i |-> !split_allocated_i[split_free_slot_i])
  else $error("gna_sched: allocated split slot reused");

  planned_in_range :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      split_alloc_i |=> (split_planned_i[$past(
      split_free_slot_i
  )] >= 3'd1) && (split_planned_i[$past(
      split_free_slot_i
  )] <= 3'(MaxChunks)))
  else $error("gna_sched: planned chunk count out of range");

  // Gather requests
  request_mask_nonzero :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      greq_valid_i |-> (greq_mask_i != '0))
  else $error("gna_sched: gather request with an empty mask");

  request_inside_row :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      greq_valid_i |-> ((greq_mask_i & ~row_blocks) == '0))
  else $error("gna_sched: gather request for a block outside the row");

  request_after_open :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      greq_valid_i |-> opened_q[greq_core_i][greq_slot_i])
  else $error("gna_sched: gather request before its unit was opened");

  request_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      greq_valid_i && !greq_ready_i |=> greq_valid_i && $stable(
      greq_core_i
  ) && $stable(
      greq_slot_i
  ) && $stable(
      greq_source_i
  ) && $stable(
      greq_segment_i
  ) && $stable(
      greq_mask_i
  ) && $stable(
      greq_coef_i
  ))
  else $error("gna_sched: gather request changed before its handshake");

  // Work units
  open_free_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      open_fire |-> !opened_q[open_core_i][open_slot_i])
  else $error("gna_sched: accumulator slot opened while in use");

  open_fields_in_range :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      open_valid_i |-> (open_blocks_i >= 3'd1) && (open_blocks_i <= 3'(BlocksPerSegment))
      && (open_beats_i <= ExpBeatsWidth'((MaxSample + 1) * BlocksPerSegment)))
  else $error("gna_sched: work unit field out of range");

  open_split_allocated :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      open_valid_i && open_split_i |-> split_allocated_i[open_split_slot_i])
  else $error("gna_sched: chunk opened on a free split slot");

  open_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      open_valid_i && !open_ready_i |=> open_valid_i && $stable(
      open_core_i
  ) && $stable(
      open_slot_i
  ) && $stable(
      open_beats_i
  ) && $stable(
      open_segment_i
  ) && $stable(
      open_split_i
  ) && $stable(
      open_split_slot_i
  ) && $stable(
      open_abc_addr_i
  ))
  else $error("gna_sched: work unit open changed before its handshake");

  final_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      final_valid_i && !final_ready_i |=> final_valid_i && $stable(
      final_slot_i
  ))
  else $error("gna_sched: final changed before its handshake");

  // Tiles
  tile_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      tile_open_valid_i && !tile_open_ready_i |=> tile_open_valid_i
      && $stable(
      tile_open_first_i
  ) && $stable(
      tile_open_vertices_i
  ))
  else $error("gna_sched: tile open changed before its handshake");

  tile_nonempty :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i)
      tile_open_valid_i |-> (tile_open_vertices_i != '0))
  else $error("gna_sched: empty tile opened");

endmodule

bind gna_sched gna_sched_checker u_sched_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .flush_i               (flush),
    .row_mask_i            (row_mask_q),
    .pass_start_i          (pass_start),
    .first_i               (pass_cfg.first),
    .rec_valid_i           (rec.valid),
    .rec_ready_i           (rec.ready),
    .rec_head_i            (rec.head),
    .rec_vertex_i          (rec.vertex),
    .store_we_i            (rec_we),
    .store_waddr_i         (rec_waddr),
    .store_wdata_i         (rec_wdata),
    .store_re_i            (rec_re),
    .store_raddr_i         (rec_raddr),
    .store_rdata_i         (rec_rdata),
    .count_re_i            (count_re),
    .count_base_valid_i    (count_base_valid),
    .count_base_forwarded_i(count_base_forwarded),
    .count_base_i          (count_base),
    .greq_valid_i          (greq.valid),
    .greq_ready_i          (greq.ready),
    .greq_core_i           (greq.core),
    .greq_slot_i           (greq.slot),
    .greq_source_i         (greq.source),
    .greq_segment_i        (greq.segment),
    .greq_mask_i           (greq.mask),
    .greq_coef_i           (greq.coef),
    .open_valid_i          (work.open_valid),
    .open_ready_i          (work.open_ready),
    .open_core_i           (work.open_core),
    .open_slot_i           (work.open_slot),
    .open_beats_i          (work.open_beats),
    .open_blocks_i         (work.open_blocks),
    .open_segment_i        (work.open_segment),
    .open_split_i          (work.open_split),
    .open_split_slot_i     (work.open_split_slot),
    .open_abc_addr_i       (work.open_abc_addr),
    .free_valid_i          (work.free_valid),
    .free_slot_i           (work.free_slot),
    .retire_valid_i        (work.retire_valid),
    .retire_slot_i         (work.retire_slot),
    .final_valid_i         (work.final_valid),
    .final_ready_i         (work.final_ready),
    .final_slot_i          (work.final_slot),
    .split_alloc_i         (split_alloc),
    .split_free_slot_i     (split_free_slot),
    .split_allocated_i     (split_allocated),
    .split_planned_i       (split_planned_count),
    .split_retired_i       (split_retired_count),
    .tile_open_valid_i     (tile.open_valid),
    .tile_open_ready_i     (tile.open_ready),
    .tile_open_first_i     (tile.open_first),
    .tile_open_vertices_i  (tile.open_vertices)
);
