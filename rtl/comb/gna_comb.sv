// Combination engine

module gna_comb
  import gna_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
          gna_ctrl_if.comb ctrl,
          gna_abcr_if.comb abc,
          gna_rd_if.client mem_rd,
          gna_wr_if.client mem_wr
);

  localparam int unsigned Dim = ArrayDim;
  localparam int unsigned RingBeats = WeightBufBytes / BeatBytes;
  localparam int unsigned IndexWidth = $clog2(RingBeats);
  localparam int unsigned LandBeats = 256;
  localparam int unsigned BurstSlots = 16;
  localparam int unsigned SlotWidth = $clog2(BurstSlots);
  localparam int unsigned PosWidth = IndexWidth + 2;
  localparam int unsigned RowWidth = $clog2(Dim);
  localparam int unsigned CountWidth = $clog2(Dim + 1);
  localparam int unsigned ColBlockWidth = $clog2(MaxOutputs / Dim + 1);
  localparam int unsigned ParamIndexWidth = $clog2(MaxOutputs / 16);
  localparam int unsigned MapWidth = MaxOutputs / BlockBytes;
  localparam int unsigned LineWidth = AddrWidth - 6;
  localparam int unsigned LaneStages = 8;

  // Copy the pass control at the boundary, then once more near the skew
  // buffers, each group of array rows, the write-back and the rest
  logic unit_start;
  logic unit_stop;
  pass_cfg_t unit_cfg;
  logic pass_start;
  logic stop;
  pass_cfg_t pass_cfg;
  logic feed_stop;
  logic feed_start;
  logic out_stop;
  logic out_start;
  pass_cfg_t out_cfg;
  // Only the start and stop of the skew copy are read
  /* verilator lint_off UNUSEDSIGNAL */
  pass_cfg_t feed_cfg;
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
  ) u_ctrl_feed (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(unit_start),
      .stop_i      (unit_stop),
      .cfg_i       (unit_cfg),
      .pass_start_o(feed_start),
      .stop_o      (feed_stop),
      .cfg_o       (feed_cfg)
  );

  gna_ctrl_pipe #(
      .Stages(CtrlLatency - 1)
  ) u_ctrl_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pass_start_i(unit_start),
      .stop_i      (unit_stop),
      .cfg_i       (unit_cfg),
      .pass_start_o(out_start),
      .stop_o      (out_stop),
      .cfg_o       (out_cfg)
  );

  // Pass mode
  logic flush;
  logic feed_flush;
  logic out_flush;
  logic out_bypass;
  logic out_bias_en;
  logic out_relu_en;
  logic bypass;
  logic array_mode;
  logic bias_en;

  assign flush       = stop || pass_start;
  assign feed_flush  = feed_stop || feed_start;
  assign out_flush   = out_stop || out_start;
  assign out_bypass  = out_cfg.comb_mode == COMB_BYPASS;
  assign out_bias_en = out_cfg.comb_mode == COMB_ARRAY;
  assign out_relu_en = out_bias_en && out_cfg.relu_en;
  assign bypass      = pass_cfg.comb_mode == COMB_BYPASS;
  assign array_mode  = !bypass;
  assign bias_en     = pass_cfg.comb_mode == COMB_ARRAY;

  // Hold copies for the array, its feed, the parameter buffer and the deskew
  logic [            Dim-1:0] row_hold;
  logic [            Dim-1:0] col_hold;
  logic                       param_hold;
  logic                       deskew_hold;

  // Loader, which registers the unit's copy of the stop as its flush
  logic                       param_write;
  logic                       param_bias;
  logic [ParamIndexWidth-1:0] param_index;
  logic                       land_push;
  logic [      SlotWidth-1:0] land_slot;
  logic [     IndexWidth-1:0] land_index;
  logic                       written;
  logic [      SlotWidth-1:0] written_slot;
  logic                       resident;
  logic [       IndexWidth:0] block_beats;
  logic [  ColBlockWidth-1:0] col_blocks;
  logic [       PosWidth-1:0] frontier;
  logic [        SlotWidth:0] advance;
  logic                       beat_release;
  logic                       weight_wait;
  logic                       params_ready;
  logic                       loader_idle;

  gna_comb_loader #(
      .Dim       (Dim),
      .RingBeats (RingBeats),
      .LandBeats (LandBeats),
      .BurstSlots(BurstSlots)
  ) u_loader (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stop_i         (unit_stop),
      .start_i        (pass_start && array_mode),
      .bias_en_i      (bias_en),
      .features_i     (pass_cfg.features),
      .outputs_i      (pass_cfg.outputs),
      .tile_vertices_i(pass_cfg.tile_vertices),
      .count_i        (pass_cfg.count),
      .weight_addr_i  (pass_cfg.weight_addr),
      .bias_addr_i    (pass_cfg.bias_addr),
      .scale_addr_i   (pass_cfg.scale_addr),
      .req_valid_o    (mem_rd.req_valid),
      .req_ready_i    (mem_rd.req_ready),
      .req_addr_o     (mem_rd.req_addr),
      .req_beats_m1_o (mem_rd.req_beats_m1),
      .req_tag_o      (mem_rd.req_tag),
      .rsp_valid_i    (mem_rd.rsp_valid),
      .rsp_tag_i      (mem_rd.rsp_tag),
      .rsp_beat_i     (mem_rd.rsp_beat),
      .param_write_o  (param_write),
      .param_bias_o   (param_bias),
      .param_index_o  (param_index),
      .land_push_o    (land_push),
      .land_slot_o    (land_slot),
      .land_index_o   (land_index),
      .written_i      (written),
      .written_slot_i (written_slot),
      .resident_o     (resident),
      .block_beats_o  (block_beats),
      .col_blocks_o   (col_blocks),
      .frontier_o     (frontier),
      .advance_o      (advance),
      .beat_release_i (beat_release),
      .params_ready_o (params_ready),
      .idle_o         (loader_idle)
  );

  // Weight buffer
  logic                       weight_read;
  logic                       weight_half;
  logic [IndexWidth-1:0]      weight_index;
  logic [       Dim-1:0][7:0] weight_word;

  gna_comb_wbuf #(
      .Dim       (Dim),
      .RingBeats (RingBeats),
      .LandBeats (LandBeats),
      .BurstSlots(BurstSlots)
  ) u_wbuf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .push_i        (land_push),
      .push_slot_i   (land_slot),
      .push_index_i  (land_index),
      .push_data_i   (mem_rd.rsp_data),
      .written_o     (written),
      .written_slot_o(written_slot),
      .read_i        (weight_read),
      .read_half_i   (weight_half),
      .read_index_i  (weight_index),
      .read_data_o   (weight_word)
  );

  // Bias and scale buffer
  logic                                     mark;
  logic [ColBlockWidth-1:0]                 mark_col_block;
  logic [          Dim-1:0][          31:0] lane_bias;
  logic [          Dim-1:0][ScaleWidth-1:0] lane_scale;
  logic [          Dim-1:0][ShiftWidth-1:0] lane_shift;

  gna_comb_param #(
      .Dim(Dim)
  ) u_param (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (feed_flush),
      .write_i         (param_write),
      .write_bias_i    (param_bias),
      .write_index_i   (param_index),
      .write_data_i    (mem_rd.rsp_data),
      .hold_i          (param_hold),
      .mark_i          (mark),
      .mark_col_block_i(mark_col_block),
      .bias_o          (lane_bias),
      .scale_o         (lane_scale),
      .shift_o         (lane_shift)
  );

  // ABC prefetch for the array
  logic                     fetch_tile_ready;
  logic                     fetch_push;
  logic                     sched_room;
  logic                     fetch_rd_valid;
  abc_addr_t                fetch_rd_addr;
  logic                     fetch_release;
  logic      [     Dim-1:0] row_busy;
  logic                     reserve;
  logic      [RowWidth-1:0] reserve_row;
  logic                     fill;
  logic      [RowWidth-1:0] fill_row;
  logic                     fetch_held;
  logic                     fetch_idle;

  gna_comb_fetch #(
      .Dim(Dim)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .enable_i       (array_mode),
      .blocks_i       (pass_cfg.blocks_per_row),
      .col_blocks_i   (col_blocks),
      .tile_valid_i   (abc.tile_valid),
      .tile_ready_o   (fetch_tile_ready),
      .tile_vertices_i(abc.tile_vertices),
      .sched_room_i   (sched_room),
      .sched_push_o   (fetch_push),
      .rd_valid_o     (fetch_rd_valid),
      .rd_addr_o      (fetch_rd_addr),
      .release_o      (fetch_release),
      .busy_i         (row_busy),
      .reserve_o      (reserve),
      .reserve_row_o  (reserve_row),
      .fill_o         (fill),
      .fill_row_o     (fill_row),
      .held_o         (fetch_held),
      .idle_o         (fetch_idle)
  );

  // Vertex group scheduler
  logic                      row0_ready;
  logic  [              6:0] row_credit;
  logic  [              4:0] bitmap_credit;
  logic                      out_reserve;
  logic  [   CountWidth-1:0] reserve_rows;
  logic  [              3:0] reserve_bitmaps;
  logic                      desc_push;
  addr_t                     desc_row_addr;
  addr_t                     desc_bitmap_addr;
  logic  [    TileWidth-1:0] desc_offset;
  logic  [ColBlockWidth-1:0] desc_col_block;
  logic  [   CountWidth-1:0] desc_count;
  logic                      desc_last_block;
  logic                      desc_tile_last;
  logic                      desc_room;
  logic                      sched_release;
  logic                      sched_feed_valid;
  logic                      sched_feed_first;
  logic                      sched_feed_last;
  logic  [              5:0] sched_feed_byte;
  logic  [   CountWidth-1:0] sched_feed_count;
  logic                      sched_weight_read;
  logic                      sched_weight_half;
  logic  [   IndexWidth-1:0] sched_weight_index;
  logic                      sched_mark;
  logic  [ColBlockWidth-1:0] sched_mark_col_block;
  logic                      feed_valid;
  logic                      feed_first;
  logic                      feed_last;
  logic  [              5:0] feed_byte;
  logic  [   CountWidth-1:0] feed_count;
  logic                      sched_idle;

  gna_comb_sched #(
      .Dim             (Dim),
      .WeightIndexWidth(IndexWidth)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .features_i        (pass_cfg.features),
      .col_blocks_i      (col_blocks),
      .block_beats_i     (block_beats),
      .out_addr_i        (pass_cfg.out_addr),
      .out_stride_i      (pass_cfg.out_stride),
      .out_bitmap_addr_i (pass_cfg.out_bitmap_addr),
      .bitmap_en_i       (pass_cfg.out_bitmap_en),
      .tile_push_i       (fetch_push),
      .tile_first_i      (abc.tile_first),
      .tile_vertices_i   (abc.tile_vertices),
      .tile_room_o       (sched_room),
      .params_ready_i    (params_ready),
      .resident_i        (resident),
      .frontier_i        (frontier),
      .advance_i         (advance),
      .beat_release_o    (sched_release),
      .weight_wait_o     (weight_wait),
      .row0_ready_i      (row0_ready),
      .row_credit_i      (row_credit),
      .bitmap_credit_i   (bitmap_credit),
      .reserve_o         (out_reserve),
      .reserve_rows_o    (reserve_rows),
      .reserve_bitmaps_o (reserve_bitmaps),
      .desc_push_o       (desc_push),
      .desc_row_addr_o   (desc_row_addr),
      .desc_bitmap_addr_o(desc_bitmap_addr),
      .desc_offset_o     (desc_offset),
      .desc_col_block_o  (desc_col_block),
      .desc_count_o      (desc_count),
      .desc_last_block_o (desc_last_block),
      .desc_tile_last_o  (desc_tile_last),
      .desc_room_i       (desc_room),
      .feed_valid_o      (sched_feed_valid),
      .feed_first_o      (sched_feed_first),
      .feed_last_o       (sched_feed_last),
      .feed_byte_o       (sched_feed_byte),
      .feed_count_o      (sched_feed_count),
      .weight_read_o     (sched_weight_read),
      .weight_half_o     (sched_weight_half),
      .weight_index_o    (sched_weight_index),
      .mark_o            (sched_mark),
      .mark_col_block_o  (sched_mark_col_block),
      .idle_o            (sched_idle)
  );

  // Hold the array while it waits for a weight row. The scheduler's feed reaches the
  // array as late as the hold does, so the array stops in the cycle of the missing step
  // and resumes in the cycle of the next one, without draining.
  gna_comb_hold #(
      .Dim             (Dim),
      .WeightIndexWidth(IndexWidth),
      .LaneStages      (LaneStages)
  ) u_hold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (feed_flush),
      .weight_wait_i   (weight_wait),
      .feed_valid_i    (sched_feed_valid),
      .feed_first_i    (sched_feed_first),
      .feed_last_i     (sched_feed_last),
      .feed_byte_i     (sched_feed_byte),
      .feed_count_i    (sched_feed_count),
      .weight_read_i   (sched_weight_read),
      .weight_half_i   (sched_weight_half),
      .weight_index_i  (sched_weight_index),
      .mark_i          (sched_mark),
      .mark_col_block_i(sched_mark_col_block),
      .beat_release_i  (sched_release),
      .feed_valid_o    (feed_valid),
      .feed_first_o    (feed_first),
      .feed_last_o     (feed_last),
      .feed_byte_o     (feed_byte),
      .feed_count_o    (feed_count),
      .weight_read_o   (weight_read),
      .weight_half_o   (weight_half),
      .weight_index_o  (weight_index),
      .mark_o          (mark),
      .mark_col_block_o(mark_col_block),
      .beat_release_o  (beat_release),
      .row_hold_o      (row_hold),
      .col_hold_o      (col_hold),
      .param_hold_o    (param_hold),
      .deskew_hold_o   (deskew_hold)
  );

  // Skew buffers
  logic [Dim-1:0]      row_valid;
  logic [Dim-1:0]      row_first;
  logic [Dim-1:0]      row_last;
  logic [Dim-1:0][7:0] row_feature;
  logic [Dim-1:0][7:0] col_weight;
  logic                underrun;

  gna_comb_skew #(
      .Dim(Dim)
  ) u_skew (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (feed_flush),
      .hold_i       (row_hold),
      .feed_valid_i (feed_valid),
      .feed_first_i (feed_first),
      .feed_last_i  (feed_last),
      .feed_byte_i  (feed_byte),
      .feed_count_i (feed_count),
      .weight_i     (weight_word),
      .reserve_i    (reserve),
      .reserve_row_i(reserve_row),
      .fill_i       (fill),
      .fill_row_i   (fill_row),
      .fill_data_i  (abc.rd_data),
      .busy_o       (row_busy),
      .row0_ready_o (row0_ready),
      .underrun_o   (underrun),
      .row_valid_o  (row_valid),
      .row_first_o  (row_first),
      .row_last_o   (row_last),
      .row_feature_o(row_feature),
      .col_weight_o (col_weight)
  );

  // Systolic array, its flush copied once more for each group of rows
  localparam int unsigned RowGroups = 8;
  localparam int unsigned GroupRows = Dim / RowGroups;

  logic [Dim-1:0]       row_flush;
  logic [Dim-1:0]       col_valid;
  logic [Dim-1:0]       col_first;
  logic [Dim-1:0][31:0] col_sum;

  for (genvar g = 0; g < RowGroups; g++) begin : g_row_group
    logic group_start;
    logic group_stop;
    // Only the start and stop of the group's copy are read
    /* verilator lint_off UNUSEDSIGNAL */
    pass_cfg_t group_cfg;
    /* verilator lint_on UNUSEDSIGNAL */

    gna_ctrl_pipe #(
        .Stages(CtrlLatency - 1)
    ) u_ctrl_rows (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .pass_start_i(unit_start),
        .stop_i      (unit_stop),
        .cfg_i       (unit_cfg),
        .pass_start_o(group_start),
        .stop_o      (group_stop),
        .cfg_o       (group_cfg)
    );

    assign row_flush[g*GroupRows+:GroupRows] = {GroupRows{group_stop || group_start}};
  end

  gna_comb_array #(
      .Dim(Dim)
  ) u_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .row_flush_i  (row_flush),
      .bus_flush_i  (out_flush),
      .row_hold_i   (row_hold),
      .col_hold_i   (col_hold),
      .row_valid_i  (row_valid),
      .row_first_i  (row_first),
      .row_last_i   (row_last),
      .row_feature_i(row_feature),
      .col_weight_i (col_weight),
      .col_valid_o  (col_valid),
      .col_first_o  (col_first),
      .col_sum_o    (col_sum),
      .array_en_o   (ctrl.perf_array_en),
      .mac_o        (ctrl.perf_mac)
  );

  // Post-processing lanes
  logic [Dim-1:0]      lane_valid;
  // Only column 0 marks the first vertex for the write-back
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Dim-1:0]      lane_first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Dim-1:0][7:0] lane_data;

  for (genvar c = 0; c < Dim; c++) begin : g_lane
    gna_comb_lane u_lane (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .flush_i  (out_flush),
        .bias_en_i(out_bias_en),
        .relu_en_i(out_relu_en),
        .bias_i   (lane_bias[c]),
        .scale_i  (lane_scale[c]),
        .shift_i  (lane_shift[c]),
        .valid_i  (col_valid[c]),
        .first_i  (col_first[c]),
        .sum_i    (col_sum[c]),
        .valid_o  (lane_valid[c]),
        .first_o  (lane_first[c]),
        .data_o   (lane_data[c])
    );
  end

  // Deskew into vertices
  logic                vertex_valid;
  logic                vertex_first;
  logic [Dim-1:0][7:0] vertex_data;

  gna_comb_deskew #(
      .Dim(Dim)
  ) u_deskew (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(out_flush),
      .hold_i (deskew_hold),
      .valid_i(lane_valid),
      .first_i(lane_first[0]),
      .data_i (lane_data),
      .valid_o(vertex_valid),
      .first_o(vertex_first),
      .data_o (vertex_data)
  );

  // Bypass path
  logic                      bypass_tile_ready;
  logic                      bypass_rd_valid;
  abc_addr_t                 bypass_rd_addr;
  logic                      bypass_release;
  logic      [          3:0] bypass_credit;
  logic                      bypass_reserve;
  logic                      bypass_bitmap_reserve;
  logic                      bypass_push;
  logic      [LineWidth-1:0] bypass_line;
  logic      [          2:0] bypass_units;
  logic                      bypass_tile_last;
  beat_t                     bypass_data;
  logic                      bypass_map_valid;
  addr_t                     bypass_map_addr;
  logic      [ MapWidth-1:0] bypass_map;
  logic                      bypass_map_end;
  logic                      bypass_map_tile_last;
  logic                      bypass_held;
  logic                      bypass_idle;

  gna_comb_bypass u_bypass (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .enable_i         (bypass),
      .bitmap_en_i      (pass_cfg.out_bitmap_en),
      .blocks_i         (pass_cfg.blocks_per_row),
      .outputs_i        (pass_cfg.outputs),
      .out_addr_i       (pass_cfg.out_addr),
      .out_stride_i     (pass_cfg.out_stride),
      .out_bitmap_addr_i(pass_cfg.out_bitmap_addr),
      .tile_valid_i     (abc.tile_valid),
      .tile_ready_o     (bypass_tile_ready),
      .tile_first_i     (abc.tile_first),
      .tile_vertices_i  (abc.tile_vertices),
      .rd_valid_o       (bypass_rd_valid),
      .rd_addr_o        (bypass_rd_addr),
      .rd_data_i        (abc.rd_data),
      .release_o        (bypass_release),
      .row_credit_i     (bypass_credit),
      .bitmap_credit_i  (bitmap_credit),
      .row_reserve_o    (bypass_reserve),
      .bitmap_reserve_o (bypass_bitmap_reserve),
      .push_o           (bypass_push),
      .push_line_o      (bypass_line),
      .push_units_o     (bypass_units),
      .push_tile_last_o (bypass_tile_last),
      .push_data_o      (bypass_data),
      .map_valid_o      (bypass_map_valid),
      .map_addr_o       (bypass_map_addr),
      .map_o            (bypass_map),
      .map_end_o        (bypass_map_end),
      .map_tile_last_o  (bypass_map_tile_last),
      .held_o           (bypass_held),
      .idle_o           (bypass_idle)
  );

  // Write-back
  logic data_bitmap;
  logic tile_held;
  logic out_idle;

  gna_comb_out #(
      .Dim(Dim)
  ) u_out (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .flush_i                (out_flush),
      .start_i                (out_start),
      .stop_i                 (out_stop),
      .bypass_i               (out_bypass),
      .bitmap_en_i            (out_cfg.out_bitmap_en),
      .outputs_i              (out_cfg.outputs),
      .out_stride_i           (out_cfg.out_stride),
      .desc_push_i            (desc_push),
      .desc_row_addr_i        (desc_row_addr),
      .desc_bitmap_addr_i     (desc_bitmap_addr),
      .desc_offset_i          (desc_offset),
      .desc_col_block_i       (desc_col_block),
      .desc_count_i           (desc_count),
      .desc_last_block_i      (desc_last_block),
      .desc_tile_last_i       (desc_tile_last),
      .desc_room_o            (desc_room),
      .vertex_valid_i         (vertex_valid),
      .vertex_first_i         (vertex_first),
      .vertex_data_i          (vertex_data),
      .reserve_i              (out_reserve),
      .reserve_rows_i         (reserve_rows),
      .reserve_bitmaps_i      (reserve_bitmaps),
      .row_credit_o           (row_credit),
      .bitmap_credit_o        (bitmap_credit),
      .bypass_reserve_i       (bypass_reserve),
      .bypass_bitmap_reserve_i(bypass_bitmap_reserve),
      .bypass_credit_o        (bypass_credit),
      .bypass_push_i          (bypass_push),
      .bypass_line_i          (bypass_line),
      .bypass_units_i         (bypass_units),
      .bypass_tile_last_i     (bypass_tile_last),
      .bypass_data_i          (bypass_data),
      .bypass_map_valid_i     (bypass_map_valid),
      .bypass_map_addr_i      (bypass_map_addr),
      .bypass_map_i           (bypass_map),
      .bypass_map_end_i       (bypass_map_end),
      .bypass_map_tile_last_i (bypass_map_tile_last),
      .req_valid_o            (mem_wr.req_valid),
      .req_ready_i            (mem_wr.req_ready),
      .req_addr_o             (mem_wr.req_addr),
      .req_beats_m1_o         (mem_wr.req_beats_m1),
      .data_valid_o           (mem_wr.data_valid),
      .data_ready_i           (mem_wr.data_ready),
      .data_o                 (mem_wr.data),
      .strb_o                 (mem_wr.strb),
      .data_last_o            (mem_wr.data_last),
      .data_bitmap_o          (data_bitmap),
      .data_mark_o            (mem_wr.data_mark),
      .sent_valid_i           (mem_wr.sent_valid),
      .sent_mark_i            (mem_wr.sent_mark),
      .rsp_valid_i            (mem_wr.rsp_valid),
      .rsp_err_i              (mem_wr.rsp_err),
      .tile_done_o            (ctrl.comb_tile_done),
      .idle_o                 (out_idle)
  );

  // ABC port
  assign abc.tile_ready        = bypass ? bypass_tile_ready : fetch_tile_ready;
  assign abc.rd_valid          = bypass ? bypass_rd_valid : fetch_rd_valid;
  assign abc.rd_addr           = bypass ? bypass_rd_addr : fetch_rd_addr;
  assign abc.release_valid     = bypass ? bypass_release : fetch_release;

  assign tile_held             = fetch_held || bypass_held;

  assign ctrl.perf_weight_wait = weight_wait;

  assign ctrl.comb_idle        = loader_idle && fetch_idle && sched_idle && out_idle && bypass_idle;

endmodule
