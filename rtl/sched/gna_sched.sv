// Aggregation scheduler

module gna_sched
  import gna_pkg::*;
  import gna_sched_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
          gna_ctrl_if.sched ctrl,
          gna_rec_if.dst    rec,
          gna_greq_if.src   greq,
          gna_work_if.sched work,
          gna_tile_if.sched tile
);

  localparam int unsigned EdgeIndexWidth = $clog2(MaxSample);
  localparam int unsigned StoreWidth = VertexWidth + 8 + BitmapWidth;
  localparam int unsigned StoreDepth = RecSlots * MaxSample;
  localparam int unsigned StoreAddrWidth = RecSlotWidth + EdgeIndexWidth;
  localparam int unsigned UnitWidth = RecSlotWidth + SegmentWidth + AccSlotWidth + 1
      + ChunkIndexWidth + VertexWidth + DegreeWidth + 1 + BlocksPerSegment + CoefWidth;
  localparam int unsigned RequestDepth = 4;

  logic flush;
  logic mean;
  bitmap_t row_mask_q;

  // Record slots
  logic ready_valid;
  logic [RecSlotWidth-1:0] ready_slot;
  logic [RecSlots-1:0] slot_single;
  logic intake_busy;
  logic opened;
  logic release_slot;
  logic [RecSlotWidth-1:0] release_index;

  // Record store, one copy read by the dispatcher and a copy of the counts read by the intake
  logic rec_we;
  logic [RecAddrWidth-1:0] rec_waddr;
  rec_word_t rec_wdata;
  logic rec_re;
  logic [RecAddrWidth-1:0] rec_raddr;
  rec_word_t rec_rdata;
  logic count_re;
  logic [RecAddrWidth-1:0] count_raddr;
  chunk_count_t count_rdata;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic count_base_valid;
  logic count_base_forwarded;
  chunk_count_t count_base;
  /* verilator lint_on UNUSEDSIGNAL */

  // Edge store
  logic store_we;
  logic [StoreAddrWidth-1:0] store_waddr;
  logic [StoreWidth-1:0] store_wdata;
  logic store_re;
  logic [StoreAddrWidth-1:0] store_raddr;
  logic [StoreWidth-1:0] store_rdata;

  // Tiles
  logic tile_head_valid;
  logic tile_head_bank;
  logic [TileWidth-1:0] tile_head_vertices;
  logic tile_pop;
  logic tile_pending;

  // Split slots
  logic split_free;
  logic [SplitSlotWidth-1:0] split_free_slot;
  logic split_alloc;
  logic [2:0] split_planned;
  logic [SplitSlots-1:0] split_allocated;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SplitSlots-1:0][2:0] split_planned_count;
  logic [SplitSlots-1:0][2:0] split_retired_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Opened units, queued per core
  logic unit_push;
  logic [NumCores-1:0] unit_pop;
  logic [NumCores-1:0] unit_empty;
  logic [UnitWidth-1:0] unit_wdata;
  logic [NumCores-1:0][UnitWidth-1:0] unit_rdata;
  logic [RecSlotWidth-1:0] push_rec_slot;
  logic [SegmentWidth-1:0] push_segment;
  logic push_split;
  logic [ChunkIndexWidth-1:0] push_chunk;
  logic push_last;
  vertex_t push_vertex;
  logic [DegreeWidth-1:0] push_degree;
  logic push_self;
  logic [BlocksPerSegment-1:0] push_self_blocks;
  coef_t push_self_coef;
  logic [NumCores-1:0][RecSlotWidth-1:0] head_rec_slot;
  logic [NumCores-1:0][SegmentWidth-1:0] head_segment;
  logic [NumCores-1:0][AccSlotWidth-1:0] head_slot;
  logic [NumCores-1:0] head_split;
  logic [NumCores-1:0][ChunkIndexWidth-1:0] head_chunk;
  vertex_t [NumCores-1:0] head_vertex;
  logic [NumCores-1:0][DegreeWidth-1:0] head_degree;
  logic [NumCores-1:0] head_self;
  logic [NumCores-1:0][BlocksPerSegment-1:0] head_self_blocks;
  coef_t [NumCores-1:0] head_self_coef;
  logic [NumCores-1:0][AccSlots-1:0] acc_busy;
  logic dispatch_pending;
  logic issue_pending;

  // Copy the pass control near its loads
  logic pass_start;
  logic stop;
  pass_cfg_t pass_cfg;

  gna_ctrl_pipe #(
      .Stages(CtrlLatency)
  ) u_ctrl_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(ctrl.pass_start),
      .stop_i      (ctrl.stop),
      .cfg_i       (ctrl.cfg),
      .pass_start_o(pass_start),
      .stop_o      (stop),
      .cfg_o       (pass_cfg)
  );

  assign flush = stop;
  assign mean  = (pass_cfg.agg_op == AGG_MEAN);

  // Blocks inside the row, set once per pass
  always_ff @(posedge clk_i) begin
    if (pass_start) begin
      for (int b = 0; b < BitmapWidth; b++) begin
        row_mask_q[b] <= (BlockCountWidth'(b) < pass_cfg.blocks_per_row);
      end
    end
  end

  gna_sched_intake #(
      .RecSlots(RecSlots),
      .EdgeIndexWidth(EdgeIndexWidth),
      .StoreWidth(StoreWidth)
  ) u_intake (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .flush_i               (flush),
      .self_en_i             (pass_cfg.self_en),
      .mean_i                (mean),
      .self_factor_i         (pass_cfg.self_factor),
      .skip_en_i             (pass_cfg.skip_en),
      .concentrated_only_i   (pass_cfg.concentrated_only),
      .threshold_i           (pass_cfg.threshold),
      .row_mask_i            (row_mask_q),
      .rec_valid_i           (rec.valid),
      .rec_ready_o           (rec.ready),
      .rec_head_i            (rec.head),
      .rec_vertex_i          (rec.vertex),
      .rec_degree_i          (rec.degree),
      .rec_weight_i          (rec.weight),
      .rec_bitmap_i          (rec.bitmap),
      .rec_last_i            (rec.last),
      .store_we_o            (store_we),
      .store_waddr_o         (store_waddr),
      .store_wdata_o         (store_wdata),
      .rec_we_o              (rec_we),
      .rec_waddr_o           (rec_waddr),
      .rec_wdata_o           (rec_wdata),
      .count_re_o            (count_re),
      .count_raddr_o         (count_raddr),
      .count_rdata_i         (count_rdata),
      .count_base_valid_o    (count_base_valid),
      .count_base_forwarded_o(count_base_forwarded),
      .count_base_o          (count_base),
      .ready_valid_o         (ready_valid),
      .ready_slot_o          (ready_slot),
      .slot_single_o         (slot_single),
      .intake_busy_o         (intake_busy),
      .opened_i              (opened),
      .release_i             (release_slot),
      .release_slot_i        (release_index)
  );

  gna_ram_1r1w #(
      .Depth(RecDepth),
      .Width(RecWidth)
  ) u_record_store (
      .clk_i  (clk_i),
      .we_i   (rec_we),
      .waddr_i(rec_waddr),
      .wdata_i(rec_wdata),
      .re_i   (rec_re),
      .raddr_i(rec_raddr),
      .rdata_o(rec_rdata)
  );

  // The intake forwards its last write where it reads the same word
  gna_ram_1r1w #(
      .Depth(RecDepth),
      .Width(CountWidth),
      .SameWordRead(1'b1),
      .HoldRead(1'b0)
  ) u_count_store (
      .clk_i  (clk_i),
      .we_i   (rec_we),
      .waddr_i(rec_waddr),
      .wdata_i(rec_wdata.counts),
      .re_i   (count_re),
      .raddr_i(count_raddr),
      .rdata_o(count_rdata)
  );

  gna_ram_1r1w #(
      .Depth(StoreDepth),
      .Width(StoreWidth)
  ) u_edge_store (
      .clk_i  (clk_i),
      .we_i   (store_we),
      .waddr_i(store_waddr),
      .wdata_i(store_wdata),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata)
  );

  gna_sched_tile u_tile (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .pass_start_i   (pass_start),
      .first_i        (pass_cfg.first),
      .count_i        (pass_cfg.count),
      .tile_vertices_i(pass_cfg.tile_vertices),
      .open_valid_o   (tile.open_valid),
      .open_ready_i   (tile.open_ready),
      .open_first_o   (tile.open_first),
      .open_vertices_o(tile.open_vertices),
      .open_bank_i    (tile.open_bank),
      .head_valid_o   (tile_head_valid),
      .head_bank_o    (tile_head_bank),
      .head_vertices_o(tile_head_vertices),
      .head_pop_i     (tile_pop),
      .pending_o      (tile_pending)
  );

  gna_sched_split #(
      .Slots(SplitSlots),
      .ChunkWidth(3)
  ) u_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .free_o         (split_free),
      .free_slot_o    (split_free_slot),
      .alloc_i        (split_alloc),
      .alloc_planned_i(split_planned),
      .retire_valid_i (work.retire_valid),
      .retire_slot_i  (work.retire_slot),
      .final_valid_o  (work.final_valid),
      .final_slot_o   (work.final_slot),
      .final_ready_i  (work.final_ready),
      .allocated_o    (split_allocated),
      .planned_o      (split_planned_count),
      .retired_o      (split_retired_count)
  );

  gna_sched_dispatch #(
      .RecSlots(RecSlots)
  ) u_dispatch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .blocks_per_row_i  (pass_cfg.blocks_per_row),
      .segments_per_row_i(pass_cfg.segments_per_row),
      .self_en_i         (pass_cfg.self_en),
      .ready_valid_i     (ready_valid),
      .ready_slot_i      (ready_slot),
      .slot_single_i     (slot_single),
      .opened_o          (opened),
      .rec_re_o          (rec_re),
      .rec_raddr_o       (rec_raddr),
      .rec_rdata_i       (rec_rdata),
      .tile_valid_i      (tile_head_valid),
      .tile_bank_i       (tile_head_bank),
      .tile_vertices_i   (tile_head_vertices),
      .tile_pop_o        (tile_pop),
      .split_free_i      (split_free),
      .split_free_slot_i (split_free_slot),
      .split_alloc_o     (split_alloc),
      .split_planned_o   (split_planned),
      .open_valid_o      (work.open_valid),
      .open_ready_i      (work.open_ready),
      .open_core_o       (work.open_core),
      .open_slot_o       (work.open_slot),
      .open_beats_o      (work.open_beats),
      .open_blocks_o     (work.open_blocks),
      .open_segment_o    (work.open_segment),
      .open_zero_o       (work.open_zero),
      .open_degree_o     (work.open_degree),
      .open_split_o      (work.open_split),
      .open_split_slot_o (work.open_split_slot),
      .open_abc_bank_o   (work.open_abc_bank),
      .open_abc_addr_o   (work.open_abc_addr),
      .free_valid_i      (work.free_valid),
      .free_slot_i       (work.free_slot),
      .unit_push_o       (unit_push),
      .unit_rec_slot_o   (push_rec_slot),
      .unit_segment_o    (push_segment),
      .unit_split_o      (push_split),
      .unit_chunk_o      (push_chunk),
      .unit_last_o       (push_last),
      .unit_vertex_o     (push_vertex),
      .unit_degree_o     (push_degree),
      .unit_self_o       (push_self),
      .unit_self_blocks_o(push_self_blocks),
      .unit_self_coef_o  (push_self_coef),
      .unit_pop_i        (unit_pop),
      .acc_busy_o        (acc_busy),
      .pending_o         (dispatch_pending)
  );

  // Opened units wait in their core's queue for their requests. The dispatcher counts each
  // core's queued units against the queue depth.
  assign unit_wdata = {
    push_rec_slot,
    push_segment,
    work.open_slot,
    push_split,
    push_chunk,
    push_vertex,
    push_degree,
    push_self,
    push_self_blocks,
    push_self_coef
  };

  for (genvar c = 0; c < NumCores; c++) begin : g_unit
    assign {
      head_rec_slot[c],
      head_segment[c],
      head_slot[c],
      head_split[c],
      head_chunk[c],
      head_vertex[c],
      head_degree[c],
      head_self[c],
      head_self_blocks[c],
      head_self_coef[c]
    } = unit_rdata[c];

    gna_fifo #(
        .Width(UnitWidth),
        .Depth(AccSlots)
    ) u_unit_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush),
        .push_i (unit_push && (work.open_core == CoreWidth'(c))),
        .wdata_i(unit_wdata),
        /* verilator lint_off PINCONNECTEMPTY */
        .full_o (),
        /* verilator lint_on PINCONNECTEMPTY */
        .pop_i  (unit_pop[c]),
        .rdata_o(unit_rdata[c]),
        .empty_o(unit_empty[c]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  gna_sched_issue #(
      .RecSlots(RecSlots),
      .EdgeIndexWidth(EdgeIndexWidth),
      .StoreWidth(StoreWidth),
      .RequestDepth(RequestDepth)
  ) u_issue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush),
      .row_mask_i          (row_mask_q),
      .unit_valid_i        (~unit_empty),
      .unit_rec_slot_i     (head_rec_slot),
      .unit_segment_i      (head_segment),
      .unit_slot_i         (head_slot),
      .unit_split_i        (head_split),
      .unit_chunk_i        (head_chunk),
      .unit_vertex_i       (head_vertex),
      .unit_degree_i       (head_degree),
      .unit_self_i         (head_self),
      .unit_self_blocks_i  (head_self_blocks),
      .unit_self_coef_i    (head_self_coef),
      .unit_pop_o          (unit_pop),
      .unit_push_i         (unit_push),
      .unit_push_rec_slot_i(push_rec_slot),
      .unit_push_last_i    (push_last),
      .release_o           (release_slot),
      .release_slot_o      (release_index),
      .store_re_o          (store_re),
      .store_raddr_o       (store_raddr),
      .store_rdata_i       (store_rdata),
      .greq_valid_o        (greq.valid),
      .greq_ready_i        (greq.ready),
      .greq_core_o         (greq.core),
      .greq_slot_o         (greq.slot),
      .greq_source_o       (greq.source),
      .greq_segment_o      (greq.segment),
      .greq_mask_o         (greq.mask),
      .greq_coef_o         (greq.coef),
      .pending_o           (issue_pending)
  );

  // Busy while any record, unit, split slot or undispatched tile is held
  assign ctrl.sched_idle = !intake_busy && !dispatch_pending && (unit_empty == '1)
      && !issue_pending
      && (acc_busy == '0) && (split_allocated == '0) && !work.final_valid && !tile_pending;

endmodule
