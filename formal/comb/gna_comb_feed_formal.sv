// Array feed proof harness

module gna_comb_feed_formal
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    // The weight frontier is free, so a narrow weight position still gives every wait pattern
    parameter int unsigned WeightIndexWidth = 2,
    localparam int unsigned PosWidth = WeightIndexWidth + 2,
    localparam int unsigned AdvanceWidth = $clog2(MaxReqBeats) + 1,
    localparam int unsigned RowWidth = $clog2(Dim),
    localparam int unsigned CountWidth = $clog2(Dim + 1),
    localparam int unsigned ColBlockWidth = $clog2(MaxOutputs / Dim + 1)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         flush_i,
    // Pass configuration
    input logic                         enable_i,
    input logic    [  FeatureWidth-1:0] features_i,
    input logic    [ ColBlockWidth-1:0] col_blocks_i,
    input logic    [WeightIndexWidth:0] block_beats_i,
    input logic                         bitmap_en_i,
    input addr_t                        out_addr_i,
    input logic    [              31:0] out_stride_i,
    input addr_t                        out_bitmap_addr_i,
    // Tiles from the ABC
    input logic                         tile_valid_i,
    input vertex_t                      tile_first_i,
    input logic    [     TileWidth-1:0] tile_vertices_i,
    // Loader and write-back
    input logic                         params_ready_i,
    input logic                         resident_i,
    input logic    [      PosWidth-1:0] frontier_i,
    input logic    [  AdvanceWidth-1:0] advance_i,
    input logic    [               6:0] row_credit_i,
    input logic    [               4:0] bitmap_credit_i,
    input logic                         desc_room_i
);

  localparam int unsigned Banks = 2;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned BlockSteps = BlockBytes;
  localparam int unsigned StepBits = $clog2(BlockSteps);
  localparam int unsigned StepWidth = FeatureWidth + 1;
  localparam int unsigned AgeWidth = $clog2(BlockSteps + 1);
  localparam int unsigned FirstAgeWidth = $clog2(Dim + 2);
  localparam int unsigned SweepWidth = BlockCountWidth + 1;
  localparam int unsigned SizeWidth = TileWidth + 1;
  localparam logic [1:0] TileIdle = 2'd0;
  localparam logic [1:0] TileRun = 2'd2;

  logic [ BlockCountWidth-1:0] blocks;
  logic                        tile_push;
  logic                        sched_room;
  logic                        fetch_held;
  logic [             Dim-1:0] row_busy;
  logic                        reserve;
  logic [        RowWidth-1:0] reserve_row;
  logic                        fill;
  logic [        RowWidth-1:0] fill_row;
  logic                        row0_ready;
  logic                        underrun;
  logic                        weight_wait;
  logic                        sched_feed_valid;
  logic                        sched_feed_first;
  logic                        sched_feed_last;
  logic [                 5:0] sched_feed_byte;
  logic [      CountWidth-1:0] sched_feed_count;
  logic                        sched_weight_read;
  logic                        sched_weight_half;
  logic [WeightIndexWidth-1:0] sched_weight_index;
  logic                        sched_mark;
  logic [   ColBlockWidth-1:0] sched_mark_col_block;
  logic                        sched_release;
  logic [             Dim-1:0] row_hold;
  logic                        feed_valid;
  logic                        feed_first;
  logic                        feed_last;
  logic [                 5:0] feed_byte;
  logic [      CountWidth-1:0] feed_count;
  logic                        desc_push;
  logic [       TileWidth-1:0] desc_offset;
  logic [   ColBlockWidth-1:0] desc_col_block;
  logic [      CountWidth-1:0] desc_count;
  logic                        desc_tile_last;

  // Take the blocks per row as the command unit derives them from the row length
  assign blocks = BlockCountWidth'((features_i + FeatureWidth'(BlockSteps - 1)) >> StepBits);

  // The four units share one flush, as the engine's equal copies of the pass control give.
  // The ports left open carry addresses and data, which no property reads.
  /* verilator lint_off PINCONNECTEMPTY */
  gna_comb_fetch #(
      .Dim(Dim)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .enable_i       (enable_i),
      .blocks_i       (blocks),
      .col_blocks_i   (col_blocks_i),
      .tile_valid_i   (tile_valid_i),
      .tile_ready_o   (),
      .tile_vertices_i(tile_vertices_i),
      .sched_room_i   (sched_room),
      .sched_push_o   (tile_push),
      .rd_valid_o     (),
      .rd_addr_o      (),
      .release_o      (),
      .busy_i         (row_busy),
      .reserve_o      (reserve),
      .reserve_row_o  (reserve_row),
      .fill_o         (fill),
      .fill_row_o     (fill_row),
      .held_o         (fetch_held),
      .idle_o         ()
  );

  gna_comb_sched #(
      .Dim             (Dim),
      .WeightIndexWidth(WeightIndexWidth)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .features_i        (features_i),
      .col_blocks_i      (col_blocks_i),
      .block_beats_i     (block_beats_i),
      .out_addr_i        (out_addr_i),
      .out_stride_i      (out_stride_i),
      .out_bitmap_addr_i (out_bitmap_addr_i),
      .bitmap_en_i       (bitmap_en_i),
      .tile_push_i       (tile_push),
      .tile_first_i      (tile_first_i),
      .tile_vertices_i   (tile_vertices_i),
      .tile_room_o       (sched_room),
      .params_ready_i    (params_ready_i),
      .resident_i        (resident_i),
      .frontier_i        (frontier_i),
      .advance_i         (advance_i),
      .beat_release_o    (sched_release),
      .weight_wait_o     (weight_wait),
      .row0_ready_i      (row0_ready),
      .row_credit_i      (row_credit_i),
      .bitmap_credit_i   (bitmap_credit_i),
      .reserve_o         (),
      .reserve_rows_o    (),
      .reserve_bitmaps_o (),
      .desc_push_o       (desc_push),
      .desc_row_addr_o   (),
      .desc_bitmap_addr_o(),
      .desc_offset_o     (desc_offset),
      .desc_col_block_o  (desc_col_block),
      .desc_count_o      (desc_count),
      .desc_last_block_o (),
      .desc_tile_last_o  (desc_tile_last),
      .desc_room_i       (desc_room_i),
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
      .idle_o            ()
  );

  gna_comb_hold #(
      .Dim             (Dim),
      .WeightIndexWidth(WeightIndexWidth)
  ) u_hold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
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
      .weight_read_o   (),
      .weight_half_o   (),
      .weight_index_o  (),
      .mark_o          (),
      .mark_col_block_o(),
      .beat_release_o  (),
      .row_hold_o      (row_hold),
      .col_hold_o      (),
      .param_hold_o    (),
      .deskew_hold_o   ()
  );

  gna_comb_skew #(
      .Dim(Dim)
  ) u_skew (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .hold_i       (row_hold),
      .feed_valid_i (feed_valid),
      .feed_first_i (feed_first),
      .feed_last_i  (feed_last),
      .feed_byte_i  (feed_byte),
      .feed_count_i (feed_count),
      .weight_i     ('0),
      .reserve_i    (reserve),
      .reserve_row_i(reserve_row),
      .fill_i       (fill),
      .fill_row_i   (fill_row),
      .fill_data_i  ('0),
      .busy_o       (row_busy),
      .row0_ready_o (row0_ready),
      .underrun_o   (underrun),
      .row_valid_o  (),
      .row_first_o  (),
      .row_last_o   (),
      .row_feature_o(),
      .col_weight_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start in reset; the harness alone relies on an initial value
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  logic live;
  logic clear;

  assign live  = started_q && rst_ni && !flush_i;
  assign clear = !rst_ni || flush_i;

  // Environment
  logic                     enable_q;
  logic [ FeatureWidth-1:0] features_q;
  logic [ColBlockWidth-1:0] col_blocks_q;
  logic                     row_length_legal;
  logic                     col_blocks_legal;
  logic                     config_held;

  always_ff @(posedge clk_i) begin
    enable_q     <= enable_i;
    features_q   <= features_i;
    col_blocks_q <= col_blocks_i;
  end

  // Copies of the inputs that the scheduler and the fetch register
  logic                     out_of_reset_q;
  logic                     bitmap_en_q;
  logic [              6:0] row_credit_q;
  logic [              4:0] bitmap_credit_q;
  logic                     desc_room_q;

  always_ff @(posedge clk_i) begin
    out_of_reset_q  <= rst_ni;
    bitmap_en_q     <= bitmap_en_i;
    row_credit_q    <= row_credit_i;
    bitmap_credit_q <= bitmap_credit_i;
    desc_room_q     <= desc_room_i;
  end

  // Tie the units' registered inputs to the last cycle's inputs, which the
  // induction cannot find by itself
  always_comb begin
    if (started_q && out_of_reset_q) begin
      sched_feature_copy : assert (u_sched.last_feature_q == features_q - 1'b1);
      sched_block_copy : assert (u_sched.last_col_block_q == col_blocks_q - 1'b1);
      sched_bitmap_copy : assert (u_sched.bitmap_en_q == bitmap_en_q);
      sched_credit_copy :
      assert ((u_sched.row_credit_q == row_credit_q)
              && (u_sched.bitmap_credit_q == bitmap_credit_q)
              && (u_sched.desc_room_q == desc_room_q));
      fetch_enable_copy : assert (u_fetch.enable_q == enable_q);
    end
  end

  assign row_length_legal = (features_i[3:0] == '0) && (features_i >= FeatureWidth'(16))
                         && (features_i <= FeatureWidth'(MaxFeatures));
  assign col_blocks_legal = (col_blocks_i != '0)
                         && (col_blocks_i <= ColBlockWidth'(MaxOutputs / Dim));
  assign config_held = (enable_i == enable_q) && (features_i == features_q)
                    && (col_blocks_i == col_blocks_q);

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    // The command unit rejects a row length off the 16-feature grid or outside 16 to 4,096
    assume (row_length_legal);
    // The loader derives the column blocks from D_OUT, 16 to 1,024
    assume (col_blocks_legal);
    // The configuration changes only while the engine is idle or flushed
    if (started_q && rst_ni && !flush_i) begin
      assume (config_held);
    end
    // A tile holds at least one vertex
    if (tile_valid_i) begin
      assume (tile_vertices_i != '0);
    end
  end

  // Step, group and tile trackers
  logic                     first_step;
  logic                     take_step;
  logic                     array_first_step;
  logic [FirstAgeWidth-1:0] first_age_q;
  logic [     AgeWidth-1:0] take_age_q;
  logic [     AgeWidth-1:0] take2_age_q;

  assign first_step       = sched_feed_valid && sched_feed_first;
  assign take_step        = sched_feed_valid && (sched_feed_byte == '0);
  assign array_first_step = feed_valid && feed_first;

  // Count the cycles since the scheduler's last first step of a group and since its last two
  // block steps, leaving out its weight waits, up to one past the skew pipeline and up to a
  // block. The hold stops the skew buffers in exactly those cycles, ArrayHoldLevels cycles
  // later, so each age that many cycles back names the pipeline stage of its step.
  always_ff @(posedge clk_i) begin
    if (clear) begin
      first_age_q <= FirstAgeWidth'(Dim + 1);
      take_age_q  <= AgeWidth'(BlockSteps);
      take2_age_q <= AgeWidth'(BlockSteps);
    end else begin
      if (first_step) begin
        first_age_q <= FirstAgeWidth'(1);
      end else if ((first_age_q != FirstAgeWidth'(Dim + 1)) && !weight_wait) begin
        first_age_q <= first_age_q + 1'b1;
      end
      if (take_step) begin
        take_age_q  <= AgeWidth'(1);
        take2_age_q <= (take_age_q == AgeWidth'(BlockSteps)) ? take_age_q : take_age_q + 1'b1;
      end else if (!weight_wait) begin
        if (take_age_q != AgeWidth'(BlockSteps)) begin
          take_age_q <= take_age_q + 1'b1;
        end
        if (take2_age_q != AgeWidth'(BlockSteps)) begin
          take2_age_q <= take2_age_q + 1'b1;
        end
      end
    end
  end

  logic [          1:0] push_id_q;
  logic [          1:0] pop_id_q;
  logic [TileWidth-1:0] tile_size_q[4];
  logic                 tile_pop;

  assign tile_pop = desc_push && desc_tile_last;

  // Number the tiles as the fetch takes them and as the scheduler retires them
  always_ff @(posedge clk_i) begin
    if (clear) begin
      push_id_q <= '0;
      pop_id_q  <= '0;
    end else begin
      if (tile_push) begin
        push_id_q <= push_id_q + 1'b1;
        tile_size_q[push_id_q] <= tile_vertices_i;
      end
      if (tile_pop) begin
        pop_id_q <= pop_id_q + 1'b1;
      end
    end
  end

  logic                     group_valid_q;
  logic [              1:0] group_id_q;
  logic [ColBlockWidth-1:0] group_col_block_q;
  logic [    TileWidth-1:0] group_offset_q;
  logic [   CountWidth-1:0] group_count_q;
  logic                     group_tile_last_q;

  // Keep the descriptor of the last group started
  always_ff @(posedge clk_i) begin
    if (clear) begin
      group_valid_q <= 1'b0;
    end else if (desc_push) begin
      group_valid_q     <= 1'b1;
      group_id_q        <= pop_id_q;
      group_col_block_q <= desc_col_block;
      group_offset_q    <= desc_offset;
      group_count_q     <= desc_count;
      group_tile_last_q <= desc_tile_last;
    end
  end

  logic [Dim-1:0] early_wait_q;
  logic           cleared_q;

  // Follow each early read until its row takes the block
  always_ff @(posedge clk_i) begin
    early_wait_q <= clear ? '0 : (early_wait_q & ~u_skew.take_held) | u_skew.early;
    cleared_q    <= clear;
  end

  // Invariants that make the properties inductive. The views below name registers of the
  // four units, so a change to those registers needs a change here.
  typedef struct packed {
    logic [1:0]                 tile;
    logic [ColBlockWidth-1:0]   col_block;
    logic [TileWidth-1:0]       offset;
    logic [BlockCountWidth-1:0] block;
  } place_t;

  // Step to the next block of the walk that the fetch and the scheduler share
  function automatic place_t next_place(place_t place, logic [TileWidth-1:0] size,
                                        logic [BlockCountWidth-1:0] row_blocks,
                                        logic [ColBlockWidth-1:0] col_blocks);
    place_t next;
    next = place;
    if ((place.block + 1'b1) < row_blocks) begin
      next.block = place.block + 1'b1;
    end else if (SizeWidth'(place.offset) + SizeWidth'(Dim) < SizeWidth'(size)) begin
      next.block  = '0;
      next.offset = place.offset + TileWidth'(Dim);
    end else if ((place.col_block + 1'b1) < col_blocks) begin
      next.block     = '0;
      next.offset    = '0;
      next.col_block = place.col_block + 1'b1;
    end else begin
      next      = '0;
      next.tile = place.tile + 1'b1;
    end
    return next;
  endfunction

  function automatic logic [CountWidth-1:0] group_rows(logic [TileWidth-1:0] size,
                                                       logic [TileWidth-1:0] offset);
    logic [TileWidth-1:0] left;
    left = size - offset;
    return (left >= TileWidth'(Dim)) ? CountWidth'(Dim) : CountWidth'(left);
  endfunction

  // Scheduler
  logic                    run;
  logic [FeatureWidth-1:0] step;
  logic                    tile_idle;
  logic                    tile_run;
  logic [   TileWidth-1:0] tile_size;
  logic [   TileWidth-1:0] tile_remain;
  logic [             1:0] queued;
  logic                    queue_read;
  logic                    queue_write;
  logic [   TileWidth-1:0] queue_head;
  logic [   TileWidth-1:0] queue_tail;

  assign run         = u_sched.run_q;
  assign step        = u_sched.step_q;
  assign tile_idle   = (u_sched.tile_state_q == TileIdle);
  assign tile_run    = (u_sched.tile_state_q == TileRun);
  assign tile_size   = u_sched.vertices_q;
  assign tile_remain = u_sched.remain_q;
  assign queued      = u_sched.u_tile_fifo.count_o;
  assign queue_read  = u_sched.u_tile_fifo.g_flops.rptr_q;
  assign queue_write = u_sched.u_tile_fifo.g_flops.wptr_q;
  assign queue_head  = u_sched.u_tile_fifo.g_flops.data_q[queue_read][TileWidth-1:0];
  assign queue_tail  = u_sched.u_tile_fifo.g_flops.data_q[!queue_read][TileWidth-1:0];

  // Fetch
  logic [       RowWidth-1:0] fetch_row;
  logic [     CountWidth-1:0] fetch_count;
  logic [      TileWidth-1:0] fetch_remain;
  logic [      TileWidth-1:0] fetch_size;
  logic [      TileWidth-1:0] fetch_offset;
  logic [  ColBlockWidth-1:0] fetch_col_block;
  logic [BlockCountWidth-1:0] fetch_block;
  logic                       fetch_read;
  logic [       RowWidth-1:0] fetch_read_row;

  assign fetch_row       = fetch_held ? reserve_row : '0;
  assign fetch_count     = u_fetch.count_q;
  assign fetch_remain    = u_fetch.remain_q;
  assign fetch_size      = u_fetch.tile_vertices_q;
  assign fetch_offset    = fetch_size - fetch_remain - TileWidth'(fetch_count);
  assign fetch_col_block = u_fetch.col_block_q;
  assign fetch_block     = u_fetch.block_q;
  assign fetch_read      = u_fetch.read_q[0];
  assign fetch_read_row  = u_fetch.read_row_q[0];

  // The group the scheduler starts next, and the last block of the last group it started
  place_t next_group;
  place_t sched_group_last;

  always_comb begin
    next_group      = '0;
    next_group.tile = pop_id_q;
    if (tile_run) begin
      next_group.col_block = desc_col_block;
      next_group.offset    = desc_offset;
    end
    sched_group_last           = '0;
    sched_group_last.tile      = group_id_q;
    sched_group_last.col_block = group_col_block_q;
    sched_group_last.offset    = group_offset_q;
    sched_group_last.block     = blocks - 1'b1;
  end

  // The scheduler's state as the skew buffers see it. The hold delays the feed by
  // ArrayHoldLevels cycles, and the skew buffers stop in the cycles in which the scheduler
  // waited as many cycles before. The skew buffers and the fetch therefore relate to this view as they
  // would to the scheduler itself without a hold, except that in a held cycle only the
  // fetch moves.
  typedef struct packed {
    logic                     run;
    logic [FeatureWidth-1:0]  step;
    logic [FeatureWidth-1:0]  gap;
    logic                     group_valid;
    logic [1:0]               group_id;
    logic [ColBlockWidth-1:0] group_col_block;
    logic [TileWidth-1:0]     group_offset;
    logic [CountWidth-1:0]    group_count;
    place_t                   next_group;
    logic [FirstAgeWidth-1:0] first_age;
    logic [AgeWidth-1:0]      take_age;
    logic [AgeWidth-1:0]      take2_age;
  } view_t;

  localparam int unsigned HoldLevels = ArrayHoldLevels;

  view_t                  sched_view;
  view_t                  reset_view;
  view_t [HoldLevels-1:0] view_q;
  view_t                  array;

  always_comb begin
    sched_view                 = '0;
    sched_view.run             = run;
    sched_view.step            = step;
    sched_view.gap             = u_sched.gap_q;
    sched_view.group_valid     = group_valid_q;
    sched_view.group_id        = group_id_q;
    sched_view.group_col_block = group_col_block_q;
    sched_view.group_offset    = group_offset_q;
    sched_view.group_count     = group_count_q;
    sched_view.next_group      = next_group;
    sched_view.first_age       = first_age_q;
    sched_view.take_age        = take_age_q;
    sched_view.take2_age       = take2_age_q;
    reset_view                 = '0;
    reset_view.first_age       = FirstAgeWidth'(Dim + 1);
    reset_view.take_age        = AgeWidth'(BlockSteps);
    reset_view.take2_age       = AgeWidth'(BlockSteps);
  end

  // Delay the view as the hold delays the feed
  always_ff @(posedge clk_i) begin
    if (clear) begin
      view_q <= {HoldLevels{reset_view}};
    end else begin
      view_q <= {view_q[HoldLevels-2:0], sched_view};
    end
  end

  assign array = view_q[HoldLevels-1];

  logic [SweepWidth-1:0] next_sweep;
  logic [SweepWidth-1:0] sweeps_done;

  assign next_sweep = SweepWidth'((StepWidth'(array.step) + StepWidth'(BlockSteps - 1))
                                  >> StepBits);
  assign sweeps_done = (array.group_valid && array.run) ? next_sweep : SweepWidth'(blocks);

  // Places in the walk, as the skew buffers see them: the last group started, the next block
  // to be swept and the block the fetch reserves
  place_t                  group_last;
  place_t                  group_first;
  place_t                  due;
  place_t                  due_next;
  place_t                  fetch_place;
  logic   [CountWidth-1:0] due_rows;

  always_comb begin
    group_last           = '0;
    group_last.tile      = array.group_id;
    group_last.col_block = array.group_col_block;
    group_last.offset    = array.group_offset;
    group_last.block     = blocks - 1'b1;
    group_first          = group_last;
    group_first.block    = '0;
    due                  = array.next_group;
    if (array.group_valid && (sweeps_done < SweepWidth'(blocks))) begin
      due       = group_last;
      due.block = BlockCountWidth'(sweeps_done);
    end
    fetch_place = '0;
    if (fetch_held) begin
      fetch_place.tile      = push_id_q - 1'b1;
      fetch_place.col_block = fetch_col_block;
      fetch_place.offset    = fetch_offset;
      fetch_place.block     = fetch_block;
    end else begin
      fetch_place.tile = push_id_q;
    end
  end

  // Properties
  logic [Dim-1:0] bank_rows[Banks];

  for (genvar r = 0; r < Dim; r++) begin : g_bank_rows
    assign bank_rows[0][r] = (r % Banks == 0);
    assign bank_rows[1][r] = (r % Banks == 1);
  end

  always_comb begin
    if (live) begin
      // Vertex groups reach the array feed at least Dim cycles apart that are not held
      if (array_first_step) begin
        groups_apart : assert (array.first_age >= FirstAgeWidth'(Dim));
      end
      // A row read early is not refilled before it takes its block
      if (fill) begin
        early_not_refilled : assert (!early_wait_q[fill_row]);
      end
      // A flush also drops the fetch's reads in flight
      if (cleared_q) begin
        no_fill_after_flush : assert (!fill);
      end
      // No row is read or takes a block before its fill
      prefetch_in_time : assert (!underrun);
    end
  end

  // Each bank serves one row per cycle, and the early read finds its bank free
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic [Dim-1:0] late_rows;

    assign late_rows = u_skew.late & bank_rows[b];

    always_comb begin
      if (live) begin
        one_late_read : assert ((late_rows & (late_rows - 1'b1)) == '0);
        early_read_free : assert (!u_skew.clash[b] || (late_rows == '0));
      end
    end
  end

`ifdef COVER_FEATURES
  // Narrow the environment to one pass of two groups, so that the covers are found quickly
  always_comb begin
    if (started_q) begin
      assume (rst_ni && !flush_i);
    end
    assume (enable_i && (features_i == FeatureWidth'(`COVER_FEATURES)));
    assume (col_blocks_i == ColBlockWidth'(1));
    assume (tile_valid_i && (tile_vertices_i == TileWidth'(Dim + Dim / 2)));
    assume (tile_first_i == '0);
    assume (params_ready_i && desc_room_i);
`ifdef COVER_HOLD
    // Wait for weights only in the second group, where the early reads come
    assume (!weight_wait || (group_valid_q && (group_offset_q != '0)));
`else
    assume (!weight_wait);
`endif
    assume ((row_credit_i == 7'd127) && (bitmap_credit_i == 5'd31));
  end

  // Reach groups exactly Dim cycles apart with rows of 16 features, and an early read with
  // rows of 80, where the last block step of a group comes 16 cycles before the next group,
  // also with the array held between the early read and its take
  always_comb begin
    if (live) begin
`ifdef COVER_GROUPS
      groups_tight : cover (array_first_step && (array.first_age == FirstAgeWidth'(Dim)));
`elsif COVER_HOLD
      early_read_held : cover (u_skew.bank_hold_q && (u_skew.early_q != '0));
`else
      early_read : cover (u_skew.early != '0);
`endif
    end
  end
`endif

  assign due_next = next_place(due, tile_size_q[due.tile], blocks, col_blocks_i);
  assign due_rows = group_rows(tile_size_q[due.tile], due.offset);

  // The fetch reserves the block due, or has reserved it whole and waits on the next, or
  // still reserves the first block of the running group while its sweep runs
  logic on_due;
  logic past_due;
  logic behind;

  assign on_due = (fetch_place == due);
  assign past_due = (fetch_place == due_next) && (fetch_row == '0);
  assign behind = array.group_valid && (sweeps_done == SweepWidth'(1)) && fetch_held
               && (fetch_place == group_first) && (fetch_row != '0);

  // Skew pipeline. At most two block steps are in it, the newer at stage take_age - 1.
  logic [Dim-1:0]                 stage_take;
  logic [Dim-1:0]                 stage_first;
  logic [Dim-1:0][CountWidth-1:0] stage_count;

  for (genvar i = 0; i < Dim; i++) begin : g_stage
    assign stage_take[i]  = u_skew.step_q[i].valid && (u_skew.step_q[i].byte_index == '0);
    assign stage_first[i] = u_skew.step_q[i].valid && u_skew.step_q[i].first;
    assign stage_count[i] = u_skew.step_q[i].count;
  end

  logic                  new_in;
  logic                  old_in;
  logic [  AgeWidth-1:0] new_stage;
  logic [  AgeWidth-1:0] old_stage;
  logic [CountWidth-1:0] new_rows;
  logic [CountWidth-1:0] old_rows;

  assign new_in    = array.take_age <= AgeWidth'(Dim);
  assign old_in    = array.take2_age <= AgeWidth'(Dim);
  assign new_stage = array.take_age - 1'b1;
  assign old_stage = array.take2_age - 1'b1;
  assign new_rows  = stage_count[RowWidth'(new_stage)];
  assign old_rows  = stage_count[RowWidth'(old_stage)];

  // Rows still to take a block of the newer or older sweep, rows reserved for blocks not yet
  // swept, and rows whose fill comes in two cycles or in this one
  logic [Dim-1:0] new_pending;
  logic [Dim-1:0] old_pending;
  logic [Dim-1:0] reserved_ahead;
  logic [Dim-1:0] filling_next;
  logic [Dim-1:0] filling;

  for (genvar r = 0; r < Dim; r++) begin : g_row
    assign new_pending[r] = new_in && (AgeWidth'(r) >= new_stage) && (CountWidth'(r) < new_rows);
    assign old_pending[r] = old_in && (AgeWidth'(r) >= old_stage) && (CountWidth'(r) < old_rows);
    assign reserved_ahead[r] = (on_due && fetch_held) ? (RowWidth'(r) < fetch_row)
                             : past_due ? (CountWidth'(r) < due_rows) : 1'b0;
    assign filling_next[r] = fetch_read && (fetch_read_row == RowWidth'(r));
    assign filling[r] = fill && (fill_row == RowWidth'(r));
  end

  // The fetch may enter a later block of a group up to Dim - 3 rows behind that block's
  // previous sweep, after reserving the first block ahead of its sweep
  localparam int unsigned FetchLag = (Dim > 5) ? Dim - 3 : 2;

  logic due_first;
  logic due_later;
  logic before_first;

  assign due_first = (due.block == '0);
  assign due_later = array.group_valid && (sweeps_done >= SweepWidth'(1))
                  && (sweeps_done < SweepWidth'(blocks));
  assign before_first = array.group_valid && array.run && (next_sweep == '0);

  // Ages of a view, and a view without a group
  function automatic logic ages_in_range(view_t view);
    return (view.first_age >= FirstAgeWidth'(1)) && (view.first_age <= FirstAgeWidth'(Dim + 1))
        && (view.take_age >= AgeWidth'(1)) && (view.take_age <= AgeWidth'(BlockSteps))
        && (view.take2_age <= AgeWidth'(BlockSteps))
        && ((view.take2_age > view.take_age) || (view.take2_age == AgeWidth'(BlockSteps)));
  endfunction

  function automatic logic no_group_idle(view_t view);
    return !view.run && (view.take_age == AgeWidth'(BlockSteps))
        && (view.take2_age == AgeWidth'(BlockSteps))
        && (view.first_age == FirstAgeWidth'(Dim + 1));
  endfunction

  // Steps and gap of a view
  function automatic logic steps_in_order(view_t view, logic [FeatureWidth-1:0] row_length);
    logic [StepWidth-1:0] first_age_min;
    logic [ AgeWidth-1:0] take_age_min;
    logic                 ok;
    first_age_min = (StepWidth'(view.step) > StepWidth'(Dim + 1)) ? StepWidth'(Dim + 1)
                                                                  : StepWidth'(view.step);
    take_age_min = (view.step[StepBits-1:0] == '0) ? AgeWidth'(BlockSteps)
                                                   : AgeWidth'(view.step[StepBits-1:0]);
    ok = ages_in_range(view);
    if (!view.group_valid) begin
      ok &= no_group_idle(view);
    end
    if (view.run) begin
      ok &= view.group_valid && (view.step < row_length);
    end
    if (view.group_valid && !view.run) begin
      ok &= (view.step == row_length - 1'b1) && (view.take_age >= AgeWidth'(16));
    end
    if (view.run && (view.step == '0)) begin
      ok &= (view.first_age >= FirstAgeWidth'(Dim)) && (view.gap >= FeatureWidth'(Dim - 1));
    end
    ok &= (StepWidth'(view.first_age) + StepWidth'(view.gap)) >= StepWidth'(Dim - 1);
    if (view.group_valid && (view.step != '0)) begin
      ok &= (StepWidth'(view.first_age) >= first_age_min) && (view.take_age >= take_age_min);
    end
    return ok;
  endfunction

  // Tile queue and the scheduler's next group
  logic queue_matches;
  logic next_group_walk;
  logic group_walk;

  assign queue_matches = (queued == 2'(push_id_q - pop_id_q)) && (queued <= 2'(QueueDepth))
                      && (queue_write == (queue_read ^ queued[0]));
  assign next_group_walk = (desc_count == group_rows(
      tile_size, desc_offset
  )) && (desc_offset[RowWidth-1:0] == '0) && (SizeWidth'(desc_offset) < SizeWidth'(tile_size)) &&
      (tile_remain == tile_size - desc_offset - TileWidth'(desc_count)) &&
      (desc_col_block < col_blocks_i);
  assign group_walk = (next_place(
      sched_group_last, tile_size_q[group_id_q], blocks, col_blocks_i
  ) == next_group) && (group_count_q == group_rows(
      tile_size_q[group_id_q], group_offset_q
  )) && (group_tile_last_q == (next_group.tile != group_id_q)) &&
      (group_col_block_q < col_blocks_i) && (group_offset_q[RowWidth-1:0] == '0) &&
      (SizeWidth'(group_offset_q) < SizeWidth'(tile_size_q[group_id_q]));

  // Fetch
  logic fetch_walk;

  assign fetch_walk = (fetch_size == tile_size_q[push_id_q-1'b1]) && (fetch_size != '0)
                   && (fetch_count == group_rows(
      fetch_size, fetch_offset
  )) && (fetch_offset[RowWidth-1:0] == '0) &&
      (SizeWidth'(fetch_remain) + SizeWidth'(fetch_count) <= SizeWidth'(fetch_size)) &&
      (fetch_col_block < col_blocks_i) && (fetch_block < blocks) &&
      (CountWidth'(fetch_row) < fetch_count);

  // Sweeps and the fetch
  logic [  AgeWidth-1:0] first_age_now;
  logic [  AgeWidth-1:0] take_age_seen;
  logic [CountWidth-1:0] first_rows_min;
  logic                  first_newest;

  assign first_age_now = AgeWidth'(array.first_age);
  assign take_age_seen = (array.take_age > AgeWidth'(Dim + 1)) ? AgeWidth'(Dim + 1)
                                                                : array.take_age;
  assign first_rows_min = (due_rows < CountWidth'(3)) ? due_rows : CountWidth'(3);
  assign first_newest = (sweeps_done == SweepWidth'(1)) || (blocks == BlockCountWidth'(1));

  // A held sweep stops the fetch that trails it, so the fetch can fall up to a row further
  // behind its own pace while that sweep is in its first rows
  logic sweep_near;

  assign sweep_near = new_in && (new_stage <= AgeWidth'(3));

  // Hold copies: the skew buffers stop HoldLevels cycles after each weight wait, and a step
  // that reaches them is never held. A flush clears the levels in the hold tree, and the
  // copies in the skew buffers follow a cycle later.
  logic [HoldLevels-1:0] wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= {wait_q[HoldLevels-2:0], weight_wait};
      if (flush_i) begin
        wait_q[HoldLevels-2:0] <= '0;
      end
    end
  end

  always_comb begin
    if (live) begin
      hold_group : assert (u_hold.row_group_q == {8{wait_q[HoldLevels-3]}});
      hold_row : assert (u_hold.row_hold_q == {Dim{wait_q[HoldLevels-2]}});
      hold_skew :
      assert ((u_skew.hold_q == {Dim{wait_q[HoldLevels-1]}})
              && (u_skew.bank_hold_q == wait_q[HoldLevels-1]));
    end
    // A flush clears the tree in one cycle
    if (started_q && cleared_q) begin
      tree_flushed : assert ((u_hold.row_group_q == '0) && (u_hold.row_hold_q == '0));
    end
  end

  for (genvar i = 0; i < HoldLevels; i++) begin : g_level
    always_comb begin
      if (live) begin
        held_feed_empty : assert (!(u_hold.feed_q[i].valid && wait_q[i]));
      end
    end
  end

  always_comb begin
    if (live) begin
      sched_steps : assert (steps_in_order(sched_view, features_i));
      array_steps : assert (steps_in_order(array, features_i));
      if (first_step) begin
        sched_groups_apart : assert (first_age_q >= FirstAgeWidth'(Dim));
      end

      tiles_queued : assert (queue_matches);
      if (queued != '0) begin
        queue_head_size : assert ((queue_head == tile_size_q[pop_id_q]) && (queue_head != '0));
      end
      if (queued == 2'd2) begin
        queue_tail_size : assert ((queue_tail == tile_size_q[pop_id_q+1'b1]) && (queue_tail != '0));
      end
      if (!tile_idle) begin
        tile_held : assert ((queued != '0) && (tile_size == tile_size_q[pop_id_q]));
      end
      if (tile_run) begin
        next_group_rows : assert (next_group_walk);
      end
      if (group_valid_q) begin
        group_follows : assert (group_walk);
      end
      if (group_valid_q && run) begin
        group_running : assert (sched_feed_count == group_count_q);
      end
      if (array.group_valid && array.run) begin
        array_group_running : assert (feed_count == array.group_count);
      end

      if (fetch_held) begin
        fetch_in_walk : assert (fetch_walk);
      end
      fetch_aligned : assert (on_due || past_due || behind);

      if (array.group_valid && new_in && !before_first) begin
        new_sweep_rows : assert (new_rows == array.group_count);
      end
      if (array.group_valid && first_newest) begin
        new_sweep_first : assert (first_age_now == take_age_seen);
      end
      if (old_in) begin
        old_sweep_last :
        assert ((first_age_now == array.take_age) && (blocks >= BlockCountWidth'(2))
                                 && (array.take2_age >= array.take_age + AgeWidth'(16)));
      end

      if (on_due && fetch_held && new_in) begin
        on_due_after_sweep :
        assert ((new_stage >= AgeWidth'(fetch_row)) || (new_stage >= AgeWidth'(new_rows)));
      end
      if (past_due && new_in) begin
        past_due_after_sweep :
        assert ((new_stage >= AgeWidth'(due_rows)) || (new_stage >= AgeWidth'(new_rows)));
      end
      if (old_in && (old_stage < AgeWidth'(new_rows)) && (old_stage < AgeWidth'(old_rows))) begin
        old_blocks_fetch : assert (behind);
      end
      if (behind) begin
        behind_ahead_of_sweep :
        assert (new_in && (AgeWidth'(fetch_row) >= new_stage + AgeWidth'(4)));
      end
      if (behind && old_in) begin
        behind_after_old :
        assert ((old_stage >= AgeWidth'(fetch_row)) || (old_stage >= AgeWidth'(old_rows)));
      end
      if (due_first && on_due && fetch_held && (fetch_row != '0) && new_in) begin
        first_after_sweep :
        assert ((new_stage >= AgeWidth'(fetch_row)) || (new_stage >= AgeWidth'(new_rows)));
      end
      if (before_first) begin
        first_ready :
        assert (u_skew.ready_q[0] && reserved_ahead[0] && (array.take_age >= AgeWidth'(16)));
      end
      if (due_first && on_due && fetch_held && reserved_ahead[0] && u_skew.ready_q[0]) begin
        first_rows_reserved : assert ((CountWidth'(fetch_row) >= first_rows_min) || sweep_near);
      end
      if (due_first && on_due && fetch_held && reserved_ahead[0] && filling[0]) begin
        first_rows_filling : assert ((fetch_row >= RowWidth'(2)) || sweep_near);
      end
      if (due_later && on_due && fetch_held) begin
        later_rows_reserved : assert (array.take_age <= AgeWidth'(fetch_row) + AgeWidth'(FetchLag));
      end
    end
  end

  for (genvar i = 0; i < Dim; i++) begin : g_stage_invariant
    logic take_here;

    assign take_here = (array.take_age == AgeWidth'(i + 1))
                    || (array.take2_age == AgeWidth'(i + 1));

    always_comb begin
      if (live) begin
        stage_step : assert (stage_take[i] == take_here);
        if (stage_take[i]) begin
          stage_rows : assert ((stage_count[i] != '0) && (stage_count[i] <= CountWidth'(Dim)));
        end
        stage_first_step : assert (stage_first[i] == (array.first_age == FirstAgeWidth'(i + 1)));
      end
    end
  end

  for (genvar r = 0; r < Dim; r++) begin : g_row_invariant
    logic reserved;
    logic first_block_fill;

    assign reserved = old_pending[r] || (new_pending[r] && !(behind && (RowWidth'(r) >= fetch_row)))
                   || (!old_pending[r] && !new_pending[r] && reserved_ahead[r]);
    assign first_block_fill = due_first && reserved_ahead[0] && u_skew.ready_q[0]
                           && !new_pending[r] && !old_pending[r];

    always_comb begin
      if (live) begin
        row_reserved : assert (row_busy[r] == reserved);
        row_ready : assert (u_skew.ready_q[r] == (row_busy[r] && !filling_next[r] && !filling[r]));
        if (filling_next[r] || filling[r]) begin
          row_one_read : assert (row_busy[r] && !(filling_next[r] && filling[r]));
        end
        if (new_pending[r] && (first_age_now != array.take_age)) begin
          later_sweep_ready : assert (u_skew.ready_q[r]);
        end
        if (old_pending[r]) begin
          old_sweep_ready : assert (u_skew.ready_q[r]);
        end
        if (new_pending[r] && filling_next[r]) begin
          new_fill_next : assert (AgeWidth'(r) >= new_stage + AgeWidth'(3));
        end
        if (new_pending[r] && filling[r]) begin
          new_fill : assert (AgeWidth'(r) >= new_stage + AgeWidth'(2));
        end
        if (first_block_fill) begin
          first_fill :
          assert (sweep_near || (!(filling_next[r] && (r < 2)) && !(filling[r] && (r < 1))));
        end
        if (due_later && filling_next[r]) begin
          later_fill_next : assert (array.take_age <= AgeWidth'(r + FetchLag + 1));
        end
        if (due_later && filling[r]) begin
          later_fill : assert (array.take_age <= AgeWidth'(r + FetchLag + 2));
        end
        if (u_skew.early_q[r]) begin
          early_from_old : assert (old_pending[r] && (old_stage == AgeWidth'(r - 1)));
        end
        if (early_wait_q[r]) begin
          early_wait_ready : assert (u_skew.ready_q[r]);
        end
        // A hold keeps the early read of the higher of two rows that take together next
        early_for_clash :
        assert (u_skew.early_q[r] == (u_skew.take_next[r] && (r > 1) && (
            (u_skew.take_next & bank_rows[r%Banks] & ~Dim'(1) & ((Dim'(1) << r) - 1'b1)) != '0)));
      end
    end
  end

endmodule
