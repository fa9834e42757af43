// Feature gather unit with source window

module gna_gather
  import gna_pkg::*;
  import gna_gather_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
          gna_ctrl_if.gather ctrl,
          gna_greq_if.dst    greq,
          gna_rd_if.client   mem_rd,
          gna_beat_if.src    beat
);

  localparam int unsigned StageDepth = 8;
  localparam int unsigned StageCountWidth = $clog2(StageDepth + 1);
  localparam int unsigned MissDepth = 16;
  localparam int unsigned MissCountWidth = $clog2(MissDepth + 1);
  localparam int unsigned FillDepth = 2;
  localparam int unsigned OfferDepth = 2;

  // Request as the scheduler offers it
  typedef struct packed {
    logic [CoreWidth-1:0]    core;
    logic [AccSlotWidth-1:0] slot;
    logic [SourceWidth-1:0]  source;
    logic [SegmentWidth-1:0] segment;
    logic [3:0]              mask;
    coef_t                   coef;
  } offer_t;

  // Request as it moves down the lookup pipeline
  typedef struct packed {
    logic [CoreWidth-1:0]    core;
    logic [AccSlotWidth-1:0] slot;
    logic [SourceWidth-1:0]  source;
    logic [3:0]              blocks;
    logic [WindowBanks-1:0]  banks;
    coef_t                   coef;
    win_addr_t               index;
    win_addr_t               addr;
  } lookup_t;

  logic [SlotLog2Width-1:0] slot_log2;
  logic [SlotLog2Width-1:0] slot_log2_q;
  win_addr_t slot_mask_q;
  win_addr_t index_mask_q;
  logic [31-$clog2(BlockBytes):0] stride_q;
  row_addr_t feat_base_q;

  offer_t offer_in;
  offer_t offer;
  logic offer_full;
  logic offer_empty;
  logic lookup_ready;
  logic accept;
  lookup_t request;
  logic [BankWidth-1:0] request_base;
  logic a_valid_q;
  logic b_valid_q;
  logic c_valid_q;
  logic d_valid_q;
  logic e_valid_q;
  lookup_t a_q;
  logic [SegmentWidth-1:0] a_segment_q;
  logic [WinGroups-1:0] a_group_q;
  lookup_t b_q;
  lookup_t c_q;
  logic [CoreWidth-1:0] d_core_q;
  logic [AccSlotWidth-1:0] d_slot_q;
  coef_t d_coef_q;
  logic [BankWidth-1:0] d_base_q;
  logic [CoreWidth-1:0] e_core_q;
  logic [AccSlotWidth-1:0] e_slot_q;
  coef_t e_coef_q;

  logic match;
  logic [WindowBanks-1:0] bank_valid;
  logic [WindowBanks-1:0] hit_banks;
  logic [3:0] hit_blocks;
  logic [3:0] missing;
  logic retag;
  logic alloc;
  ctx_t free_ctx;
  logic [ContextWidth:0] ctx_busy_count;
  logic [WindowBanks-1:0] d_hit_banks_q;
  logic [3:0] d_missing_q;
  logic [3:0] e_missing_q;
  ctx_t d_ctx_q;
  ctx_t e_ctx_q;
  beat_t [WindowBanks-1:0] bank_data;
  row_addr_t e_row;

  logic [WindowBanks-1:0] fill_write;
  line_t [WindowBanks-1:0] fill_line;
  logic [WindowBanks-1:0] fill_pop;
  logic [WindowBanks-1:0] fill_drop;
  logic fills_empty;

  logic miss_push;
  miss_t miss_entry;
  logic [MissCountWidth-1:0] miss_count;
  logic miss_idle;

  miss_tag_t rsp_tag;
  logic r0_valid_q;
  ctx_t r0_ctx_q;
  logic [BlockWidth-1:0] r0_first_q;
  logic [AccSlotWidth-1:0] r0_slot_q;
  logic [CoreWidth-1:0] r0_core_q;
  coef_t r0_coef_q;
  logic [BlockWidth-1:0] r0_index_q;
  beat_t r0_data_q;
  logic r0_err_q;
  logic r1_valid_q;
  ctx_t r1_ctx_q;
  logic [BlockWidth-1:0] r1_first_q;
  logic [AccSlotWidth-1:0] r1_slot_q;
  logic [CoreWidth-1:0] r1_core_q;
  coef_t r1_coef_q;
  logic [BlockWidth-1:0] r1_index_q;
  beat_t r1_data_q;
  logic r1_err_q;
  logic [BlockWidth-1:0] r1_block;
  logic r1_live;
  win_addr_t r1_ctx_addr;
  win_addr_t r1_fill_addr;

  logic [NumCores-1:0] miss_next;
  logic [NumCores-1:0] miss_beat;
  logic [NumCores-1:0] stage_valid;
  logic stage_empty;
  staged_t [NumCores-1:0] stage_beat;
  staged_t [WindowBanks-1:0] stage_entry;
  logic [NumCores-1:0][WindowBanks-1:0] stage_popped;
  logic [NumCores-1:0][WindowBanks-1:0][StageCountWidth-1:0] reserved_q;
  logic [NumCores-1:0][WindowBanks-1:0] stage_room;
  logic [NumCores-1:0] out_valid_q;
  staged_t [NumCores-1:0] out_beat_q;

  logic miss_room;
  logic ctx_room;
  logic perf_hit_q;
  logic perf_miss_q;

  // Copy the pass control at the boundary, then once more near the banks, the
  // staging and the rest
  logic unit_start;
  logic unit_stop;
  pass_cfg_t unit_cfg;
  logic pass_start;
  logic stop;
  pass_cfg_t pass_cfg;
  logic banks_stop;
  logic stage_stop;
  // Only the stop of the bank and staging copies is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic banks_start;
  pass_cfg_t banks_cfg;
  logic stage_start;
  pass_cfg_t stage_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  gna_ctrl_pipe #(
      .Stages(1)
  ) u_ctrl_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(ctrl.pass_start),
      .stop_i      (ctrl.stop),
      .cfg_i       (ctrl.cfg),
      .pass_start_o(unit_start),
      .stop_o      (unit_stop),
      .cfg_o       (unit_cfg)
  );

  gna_ctrl_pipe #(
      .Stages(CtrlLatency - 1)
  ) u_ctrl_main (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(unit_start),
      .stop_i      (unit_stop),
      .cfg_i       (unit_cfg),
      .pass_start_o(pass_start),
      .stop_o      (stop),
      .cfg_o       (pass_cfg)
  );

  gna_ctrl_pipe #(
      .Stages(CtrlLatency - 1)
  ) u_ctrl_banks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(unit_start),
      .stop_i      (unit_stop),
      .cfg_i       (unit_cfg),
      .pass_start_o(banks_start),
      .stop_o      (banks_stop),
      .cfg_o       (banks_cfg)
  );

  gna_ctrl_pipe #(
      .Stages(CtrlLatency - 1)
  ) u_ctrl_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(unit_start),
      .stop_i      (unit_stop),
      .cfg_i       (unit_cfg),
      .pass_start_o(stage_start),
      .stop_o      (stage_stop),
      .cfg_o       (stage_cfg)
  );

  // Size the slot as the row's block count rounded up to a power of two
  always_comb begin
    logic [BlockCountWidth-1:0] last_block;
    last_block = pass_cfg.blocks_per_row - 1'b1;
    slot_log2  = '0;
    for (int i = 0; i < BlockCountWidth; i++) begin
      if (last_block[i]) begin
        slot_log2 = SlotLog2Width'(i + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_log2_q  <= '0;
      slot_mask_q  <= '1;
      index_mask_q <= '1;
    end else if (pass_start) begin
      slot_log2_q  <= slot_log2;
      slot_mask_q  <= win_addr_t'('1) << slot_log2;
      index_mask_q <= win_addr_t'('1) >> slot_log2;
    end
  end

  // Keep the feature array of the pass beside the address pipeline
  always_ff @(posedge clk_i) begin
    if (pass_start) begin
      stride_q    <= pass_cfg.feat_stride[31:$clog2(BlockBytes)];
      feat_base_q <= pass_cfg.feat_addr[AddrWidth-1:$clog2(BlockBytes)];
    end
  end

  // Queue offered requests in two entries, so that ready comes from a register and a request
  // still enters every cycle. The queue empties on a stop, as the lookup pipeline does.
  always_comb begin
    offer_in.core = greq.core;
    offer_in.slot = greq.slot;
    offer_in.source = greq.source[SourceWidth-1:0];
    offer_in.segment = greq.segment;
    offer_in.mask = greq.mask;
    offer_in.coef = greq.coef;
  end

  gna_fifo #(
      .Width($bits(offer_t)),
      .Depth(OfferDepth)
  ) u_offer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(stop),
      .push_i (greq.valid && greq.ready),
      .wdata_i(offer_in),
      .full_o (offer_full),
      .pop_i  (accept),
      .rdata_o(offer),
      .empty_o(offer_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign greq.ready   = !stop && !offer_full;

  // Place the request in the window
  assign request_base = BankWidth'(offer.source[BankWidth-1:0] << slot_log2_q);
  always_comb begin
    request.core = offer.core;
    request.slot = offer.slot;
    request.source = offer.source;
    request.blocks = offer.mask;
    request.coef = offer.coef;
    request.index = win_addr_t'(offer.source) & index_mask_q;
    request.addr = (win_addr_t'(offer.source) << slot_log2_q)
        | win_addr_t'({offer.segment, {BankWidth{1'b0}}});
    for (int k = 0; k < WindowBanks; k++) begin
      request.banks[k] = offer.mask[BankWidth'(k)-request_base];
    end
  end

  // Reserve staging room for every requested block and a miss entry and context. The lookup
  // takes the queue's oldest request only when all of its room is free. A reservation ends when
  // its beat leaves staging for the core, or in C when the block misses.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      reserved_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        for (int k = 0; k < WindowBanks; k++) begin
          logic take;
          logic drain;
          logic release_miss;
          take = accept && offer.core == CoreWidth'(c) && request.banks[k];
          drain = stage_popped[c][k];
          release_miss = c_valid_q && c_q.core == CoreWidth'(c) && c_q.banks[k] && !hit_banks[k];
          reserved_q[c][k] <= reserved_q[c][k] + StageCountWidth'(take)
              - StageCountWidth'(drain) - StageCountWidth'(release_miss);
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      for (int k = 0; k < WindowBanks; k++) begin
        stage_room[c][k] = reserved_q[c][k] < StageCountWidth'(StageDepth);
      end
    end
  end

  assign miss_room = (MissCountWidth + 1)'(miss_count) + (MissCountWidth + 1)'(a_valid_q)
      + (MissCountWidth + 1)'(b_valid_q) + (MissCountWidth + 1)'(c_valid_q)
      + (MissCountWidth + 1)'(d_valid_q) + (MissCountWidth + 1)'(e_valid_q)
      < (MissCountWidth + 1)'(MissDepth);
  assign ctx_room = (ContextWidth + 1)'(ctx_busy_count) + (ContextWidth + 1)'(a_valid_q)
      + (ContextWidth + 1)'(b_valid_q) + (ContextWidth + 1)'(c_valid_q)
      < (ContextWidth + 1)'(NumContexts - 2);

  assign lookup_ready = !stop && miss_room && ctx_room
      && (request.banks & ~stage_room[offer.core]) == '0;
  assign accept = !offer_empty && lookup_ready;

  // Advance the lookup pipeline, which never stalls
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
    end else begin
      a_valid_q <= accept;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
      e_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      a_q <= request;
      a_segment_q <= offer.segment;
      a_group_q <= WinGroups'(1) << request.index[WinAddrWidth-1:WinHalfWidth];
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_q <= a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      c_q <= b_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      d_core_q <= c_q.core;
      d_slot_q <= c_q.slot;
      d_coef_q <= c_q.coef;
      d_base_q <= c_q.addr[BankWidth-1:0];
      d_hit_banks_q <= hit_banks;
      d_missing_q <= missing;
      d_ctx_q <= free_ctx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      e_core_q <= d_core_q;
      e_slot_q <= d_slot_q;
      e_coef_q <= d_coef_q;
      e_missing_q <= d_missing_q;
      e_ctx_q <= d_ctx_q;
    end
  end

  // Read the tag in A, compare in B
  gna_gather_tags u_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (pass_start),
      .slot_mask_i  (slot_mask_q),
      .read_valid_i (a_valid_q),
      .read_index_i (a_q.index),
      .read_group_i (a_group_q),
      .cmp_valid_i  (b_valid_q),
      .cmp_index_i  (b_q.index),
      .cmp_tag_i    (b_q.source[SourceWidth-1:TagLow]),
      .cmp_line_i   (b_q.addr[WinAddrWidth-1:BankWidth]),
      .match_o      (match),
      .bank_valid_o (bank_valid),
      .retag_i      (retag),
      .retag_index_i(c_q.index),
      .retag_tag_i  (c_q.source[SourceWidth-1:TagLow]),
      .retag_addr_i (c_q.addr),
      .fill_i       (fill_write),
      .fill_line_i  (fill_line)
  );

  // Decide in C: read hits, retag on a tag miss, open a context for missing blocks. The banks
  // are read in this cycle, so no later retag falls between a hit's lookup and its read.
  assign hit_banks = c_q.banks & bank_valid & {WindowBanks{match}};
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      hit_blocks[b] = hit_banks[BankWidth'(b)+c_q.addr[BankWidth-1:0]];
    end
  end
  assign missing = c_q.blocks & ~hit_blocks;
  assign retag   = c_valid_q && !match;
  assign alloc   = c_valid_q && missing != '0;

  gna_gather_ctx u_ctx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (stop),
      .slot_mask_i  (slot_mask_q),
      .alloc_i      (alloc),
      .alloc_addr_i (c_q.addr),
      .alloc_beats_i(BeatCountWidth'($countones(missing))),
      .free_ctx_o   (free_ctx),
      .busy_count_o (ctx_busy_count),
      .beat_i       (r1_valid_q),
      .beat_ctx_i   (r1_ctx_q),
      .beat_live_o  (r1_live),
      .beat_addr_o  (r1_ctx_addr),
      .retag_i      (retag),
      .retag_addr_i (c_q.addr)
  );

  gna_gather_banks #(
      .FillDepth(FillDepth)
  ) u_banks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (banks_stop),
      .slot_mask_i (slot_mask_q),
      .read_i      (hit_banks & {WindowBanks{c_valid_q}}),
      .read_line_i (c_q.addr[WinAddrWidth-1:BankWidth]),
      .read_data_o (bank_data),
      .fill_i      (r1_valid_q && r1_live && !r1_err_q),
      .fill_addr_i (r1_fill_addr),
      .fill_data_i (r1_data_q),
      .retag_i     (retag),
      .retag_addr_i(c_q.addr),
      .write_o     (fill_write),
      .write_line_o(fill_line),
      .fill_pop_o  (fill_pop),
      .fill_drop_o (fill_drop),
      .empty_o     (fills_empty)
  );

  // Count each request once, as a miss when any block misses
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      perf_hit_q  <= 1'b0;
      perf_miss_q <= 1'b0;
    end else begin
      perf_hit_q  <= c_valid_q && missing == '0;
      perf_miss_q <= c_valid_q && missing != '0;
    end
  end

  assign ctrl.perf_win_hit  = perf_hit_q;
  assign ctrl.perf_win_miss = perf_miss_q;

  // Compute the row address beside the lookup
  gna_gather_addr u_addr (
      .clk_i    (clk_i),
      .enable_i ({d_valid_q, c_valid_q, b_valid_q, a_valid_q}),
      .source_i (a_q.source),
      .segment_i(a_segment_q),
      .stride_i (stride_q),
      .base_i   (feat_base_q),
      .row_o    (e_row)
  );

  // Queue missing blocks in E
  assign miss_push = e_valid_q && e_missing_q != '0;
  always_comb begin
    miss_entry.ctx = e_ctx_q;
    miss_entry.core = e_core_q;
    miss_entry.slot = e_slot_q;
    miss_entry.coef = e_coef_q;
    miss_entry.blocks = e_missing_q;
    miss_entry.row = e_row;
  end

  gna_gather_miss #(
      .Depth(MissDepth)
  ) u_miss (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (stop),
      .push_i        (miss_push),
      .push_miss_i   (miss_entry),
      .count_o       (miss_count),
      .idle_o        (miss_idle),
      .req_valid_o   (mem_rd.req_valid),
      .req_ready_i   (mem_rd.req_ready),
      .req_addr_o    (mem_rd.req_addr),
      .req_beats_m1_o(mem_rd.req_beats_m1),
      .req_tag_o     (mem_rd.req_tag)
  );

  // Register returning beats twice. The first register keeps the port apart from the staging
  // hold, which must reach the staging RAMs' read address within the cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      r0_valid_q <= 1'b0;
      r1_valid_q <= 1'b0;
    end else begin
      r0_valid_q <= mem_rd.rsp_valid;
      r1_valid_q <= r0_valid_q;
    end
  end

  // Keep the tag fields and the beat index within the segment
  assign rsp_tag = mem_rd.rsp_tag;

  always_ff @(posedge clk_i) begin
    if (mem_rd.rsp_valid) begin
      r0_ctx_q   <= rsp_tag.ctx;
      r0_first_q <= rsp_tag.first_block;
      r0_slot_q  <= rsp_tag.slot;
      r0_core_q  <= rsp_tag.core;
      r0_coef_q  <= rsp_tag.coef;
      r0_index_q <= mem_rd.rsp_beat[BlockWidth-1:0];
      r0_data_q  <= mem_rd.rsp_data;
      r0_err_q   <= mem_rd.rsp_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r0_valid_q) begin
      r1_ctx_q   <= r0_ctx_q;
      r1_first_q <= r0_first_q;
      r1_slot_q  <= r0_slot_q;
      r1_core_q  <= r0_core_q;
      r1_coef_q  <= r0_coef_q;
      r1_index_q <= r0_index_q;
      r1_data_q  <= r0_data_q;
      r1_err_q   <= r0_err_q;
    end
  end

  assign r1_block = r1_first_q + r1_index_q;
  assign r1_fill_addr = {
    r1_ctx_addr[WinAddrWidth-1:BankWidth], r1_ctx_addr[BankWidth-1:0] + r1_block
  };

  // Stage hit beats per core and bank in D
  always_comb begin
    for (int k = 0; k < WindowBanks; k++) begin
      stage_entry[k].slot  = d_slot_q;
      stage_entry[k].block = BankWidth'(k) - d_base_q;
      stage_entry[k].coef  = d_coef_q;
      stage_entry[k].data  = bank_data[k];
    end
  end

  // Keep a core free of staged beats in the cycle its miss beat arrives, one cycle ahead
  for (genvar c = 0; c < NumCores; c++) begin : g_miss
    assign miss_next[c] = r0_valid_q && r0_core_q == CoreWidth'(c);
    assign miss_beat[c] = r1_valid_q && r1_core_q == CoreWidth'(c);
  end

  gna_gather_stage #(
      .Depth(StageDepth)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (stage_stop),
      .next_push_i(hit_banks & {WindowBanks{c_valid_q}}),
      .next_core_i(c_q.core),
      .push_beat_i(stage_entry),
      .hold_i     (miss_next),
      .popped_o   (stage_popped),
      .valid_o    (stage_valid),
      .beat_o     (stage_beat),
      .empty_o    (stage_empty)
  );

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    // Give the core its miss beat first, else a staged hit
    always_ff @(posedge clk_i) begin
      if (!rst_ni || stop) begin
        out_valid_q[c] <= 1'b0;
      end else begin
        out_valid_q[c] <= miss_beat[c] || stage_valid[c];
      end
    end

    always_ff @(posedge clk_i) begin
      if (miss_beat[c]) begin
        out_beat_q[c] <= '{slot: r1_slot_q, block: r1_block, coef: r1_coef_q, data: r1_data_q};
      end else if (stage_valid[c]) begin
        out_beat_q[c] <= stage_beat[c];
      end
    end

    assign beat.valid[c] = out_valid_q[c];
    assign beat.slot[c]  = out_beat_q[c].slot;
    assign beat.block[c] = out_beat_q[c].block;
    assign beat.coef[c]  = out_beat_q[c].coef;
    assign beat.data[c]  = out_beat_q[c].data;
  end

  // Report idle only with nothing held or in flight
  assign ctrl.gather_idle = offer_empty
      && !(a_valid_q || b_valid_q || c_valid_q || d_valid_q || e_valid_q)
      && !r0_valid_q && !r1_valid_q && miss_idle && ctx_busy_count == '0 && stage_empty
      && fills_empty && out_valid_q == '0;

endmodule
