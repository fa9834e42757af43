// SIMD engine checks

module gna_simd_checker
  import gna_pkg::*;
#(
    parameter  int unsigned MergeLanes     = 16,
    localparam int unsigned MergeGroups    = LanesPerCore / MergeLanes,
    localparam int unsigned MergeGroupBits = MergeLanes * AccWidth
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                stop_i,
    input logic                                                pass_start_i,
    input logic      [BlockCountWidth-1:0]                     blocks_per_row_i,
    input logic                                                open_valid_i,
    input logic                                                open_ready_i,
    input logic      [      CoreWidth-1:0]                     open_core_i,
    input logic      [   AccSlotWidth-1:0]                     open_slot_i,
    input logic      [  ExpBeatsWidth-1:0]                     open_beats_i,
    input logic      [                2:0]                     open_blocks_i,
    input logic      [    DegreeWidth-1:0]                     open_degree_i,
    input logic                                                open_split_i,
    input logic      [ SplitSlotWidth-1:0]                     open_split_slot_i,
    input logic      [       NumCores-1:0]                     free_valid_i,
    input logic      [       NumCores-1:0][  AccSlotWidth-1:0] free_slot_i,
    input logic                                                retire_valid_i,
    input logic      [ SplitSlotWidth-1:0]                     retire_slot_i,
    input logic                                                final_valid_i,
    input logic                                                final_ready_i,
    input logic      [ SplitSlotWidth-1:0]                     final_slot_i,
    input logic      [       NumCores-1:0]                     beat_valid_i,
    input logic      [       NumCores-1:0][  AccSlotWidth-1:0] beat_slot_i,
    input logic                                                abc_valid_i,
    input logic                                                abc_ready_i,
    input logic                                                abc_bank_i,
    input abc_addr_t                                           abc_addr_i,
    input logic      [                2:0]                     abc_blocks_i,
    input logic      [   SegmentWidth-1:0]                     abc_segment_i,
    input logic      [                8:0]                     lanes_active_i,
    input logic                                                idle_i,
    input logic      [   FeatureWidth-1:0]                     features_i,
    input logic                                                merge_write_i,
    input logic      [   SegmentWidth-1:0]                     merge_segment_i,
    input logic      [                1:0]                     merge_block_i,
    input logic      [    MergeGroups-1:0]                     merge_groups_i,
    input logic      [    MergeGroups-1:0][MergeGroupBits-1:0] merge_held_i
);

  localparam int unsigned ChunkCountWidth = 8;

  logic                                                               open;
  logic                                                               final_take;
  logic [       NumCores-1:0][       AccSlots-1:0]                    busy_q;
  logic [       NumCores-1:0][       AccSlots-1:0]                    collecting_q;
  logic [       NumCores-1:0][       AccSlots-1:0][ExpBeatsWidth-1:0] remaining_q;
  logic [     SplitSlots-1:0][ChunkCountWidth-1:0]                    opened_q;
  logic [     SplitSlots-1:0][ChunkCountWidth-1:0]                    retired_q;
  logic [BlockCountWidth-1:0]                                         first_block;
  logic [BlockCountWidth-1:0]                                         row_blocks_left;
  logic [   FeatureWidth-1:0]                                         row_groups;
  logic [   FeatureWidth-1:0]                                         merge_first_group;
  logic [    MergeGroups-1:0]                                         merge_in_row;

  assign open       = open_valid_i && open_ready_i;
  assign final_take = final_valid_i && final_ready_i;

  // Track slots, beats and chunks as the scheduler sees them
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i || pass_start_i) begin
      busy_q       <= '0;
      collecting_q <= '0;
      remaining_q  <= '0;
      opened_q     <= '0;
      retired_q    <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (beat_valid_i[core] && remaining_q[core][beat_slot_i[core]] != '0) begin
          remaining_q[core][beat_slot_i[core]] <= remaining_q[core][beat_slot_i[core]] - 1'b1;
          if (remaining_q[core][beat_slot_i[core]] == ExpBeatsWidth'(1)) begin
            collecting_q[core][beat_slot_i[core]] <= 1'b0;
          end
        end
        if (free_valid_i[core]) begin
          busy_q[core][free_slot_i[core]] <= 1'b0;
        end
      end
      if (open) begin
        busy_q[open_core_i][open_slot_i]       <= 1'b1;
        collecting_q[open_core_i][open_slot_i] <= (open_beats_i != '0);
        remaining_q[open_core_i][open_slot_i]  <= open_beats_i;
      end
      if (open && open_split_i) begin
        opened_q[open_split_slot_i] <= opened_q[open_split_slot_i] + 1'b1;
      end
      if (retire_valid_i) begin
        retired_q[retire_slot_i] <= retired_q[retire_slot_i] + 1'b1;
      end
      if (final_take) begin
        opened_q[final_slot_i]  <= '0;
        retired_q[final_slot_i] <= '0;
      end
    end
  end

  // Beats only go to open slots that still expect them
  for (genvar core = 0; core < NumCores; core++) begin : g_core
    beat_to_open_slot :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
        beat_valid_i[core] |-> collecting_q[core][beat_slot_i[core]])
    else $error("gna_simd: beat to core %0d slot %0d which expects none", core, beat_slot_i[core]);

    free_of_busy_slot :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
        free_valid_i[core] |-> busy_q[core][free_slot_i[core]]
        && !collecting_q[core][free_slot_i[core]])
    else $error("gna_simd: core %0d freed slot %0d before completion", core, free_slot_i[core]);
  end

  open_of_free_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      open |-> !busy_q[open_core_i][open_slot_i])
  else $error("gna_simd: open of busy slot %0d in core %0d", open_slot_i, open_core_i);

  open_shape :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      open |-> open_blocks_i inside {[3'd1 : 3'd4]} && open_degree_i <= DegreeWidth'(MaxSample))
  else $error("gna_simd: open with %0d blocks, degree %0d", open_blocks_i, open_degree_i);

  // Each chunk retires once, and a final follows the retirement of every chunk
  retire_once :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      retire_valid_i |-> retired_q[retire_slot_i] < opened_q[retire_slot_i])
  else $error("gna_simd: split slot %0d retired more chunks than opened", retire_slot_i);

  final_after_retire :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      final_take |-> retired_q[final_slot_i] != '0
      && retired_q[final_slot_i] == opened_q[final_slot_i])
  else $error("gna_simd: final of split slot %0d without all chunks retired", final_slot_i);

  final_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      final_valid_i && !final_ready_i |=> final_valid_i && $stable(
      final_slot_i
  ))
  else $error("gna_simd: final request changed before it was taken");

  // Writes stay inside the row and cover the segment's blocks in it
  assign first_block     = BlockCountWidth'({abc_segment_i, 2'b00});
  assign row_blocks_left = blocks_per_row_i - first_block;

  abc_write_in_row :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      abc_valid_i |-> first_block < blocks_per_row_i && abc_blocks_i != '0
      && BlockCountWidth'(abc_blocks_i) == ((row_blocks_left > BlockCountWidth'(BlocksPerSegment)) ?
      BlockCountWidth'(BlocksPerSegment) : row_blocks_left))
  else $error("gna_simd: ABC write of %0d blocks for segment %0d", abc_blocks_i, abc_segment_i);

  abc_write_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      abc_valid_i && !abc_ready_i |=> abc_valid_i && $stable(
      abc_bank_i
  ) && $stable(
      abc_addr_i
  ) && $stable(
      abc_blocks_i
  ))
  else $error("gna_simd: ABC write changed before it was accepted");

  lanes_in_range :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      lanes_active_i <= 9'(NumCores * LanesPerCore))
  else $error("gna_simd: %0d active lanes", lanes_active_i);

  // Merge only lane groups that start below the row's end
  assign row_groups        = features_i >> $clog2(MergeLanes);
  assign merge_first_group = FeatureWidth'({merge_segment_i, merge_block_i, 2'b00});
  for (genvar group = 0; group < MergeGroups; group++) begin : g_merge_group
    assign merge_in_row[group] = row_groups > merge_first_group + FeatureWidth'(group);
  end

  merge_groups_in_row :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      merge_write_i |-> (merge_groups_i & ~merge_in_row) == '0)
  else $error("gna_simd: merge of lane groups past the row's end");

  // Hold every lane group of the merge result that the merge does not write, to save its power
  for (genvar group = 0; group < MergeGroups; group++) begin : g_merge_quiet
    merge_group_quiet :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
        !(merge_write_i && merge_groups_i[group]) |=> $stable(
        merge_held_i[group]
    ))
    else $error("gna_simd: merge result lane group %0d changed without a merge of it", group);
  end

  // Busy whenever a slot is held
  busy_while_slot_held :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i) busy_q != '0 |-> !idle_i)
  else $error("gna_simd: idle while a slot is held");

endmodule

bind gna_simd gna_simd_checker #(
    .MergeLanes(GroupLanes)
) u_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .stop_i           (stop),
    .pass_start_i     (pass_start),
    .blocks_per_row_i (pass_cfg.blocks_per_row),
    .open_valid_i     (work.open_valid),
    .open_ready_i     (work.open_ready),
    .open_core_i      (work.open_core),
    .open_slot_i      (work.open_slot),
    .open_beats_i     (work.open_beats),
    .open_blocks_i    (work.open_blocks),
    .open_degree_i    (work.open_degree),
    .open_split_i     (work.open_split),
    .open_split_slot_i(work.open_split_slot),
    .free_valid_i     (work.free_valid),
    .free_slot_i      (work.free_slot),
    .retire_valid_i   (work.retire_valid),
    .retire_slot_i    (work.retire_slot),
    .final_valid_i    (work.final_valid),
    .final_ready_i    (work.final_ready),
    .final_slot_i     (work.final_slot),
    .beat_valid_i     (beat.valid),
    .beat_slot_i      (beat.slot),
    .abc_valid_i      (abc_wr.valid),
    .abc_ready_i      (abc_wr.ready),
    .abc_bank_i       (abc_wr.bank),
    .abc_addr_i       (abc_wr.addr),
    .abc_blocks_i     (abc_wr.blocks),
    .abc_segment_i    (abc_segment),
    .lanes_active_i   (ctrl.perf_lanes_active),
    .idle_i           (ctrl.simd_idle),
    .features_i       (pass_cfg.features),
    .merge_write_i    (u_merge.merge_write),
    .merge_segment_i  (u_merge.merge_segment_q),
    .merge_block_i    (u_merge.merge_block_q),
    .merge_groups_i   (u_merge.merge_groups_q),
    .merge_held_i     (u_merge.written_q)
);
