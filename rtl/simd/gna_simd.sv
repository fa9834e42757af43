// SIMD aggregation engine

module gna_simd
  import gna_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
          gna_ctrl_if.simd ctrl,
          gna_work_if.simd work,
          gna_beat_if.dst  beat,
          gna_abcw_if.simd abc_wr,
          gna_bias_if.dst  bias
);

  localparam int unsigned GroupLanes = 16;
  localparam int unsigned LaneGroups = LanesPerCore / GroupLanes;
  localparam int unsigned LaneCountWidth = $clog2(LanesPerCore + 1);
  localparam int unsigned Sources = NumCores + 1;

  logic                                                           flush;
  logic                                                           open;

  // Core drain ports
  logic      [    NumCores-1:0]                                   drain_valid;
  logic      [    NumCores-1:0]                                   drain_split;
  logic      [    NumCores-1:0]                                   drain_ack;
  logic      [    NumCores-1:0][  AccSlotWidth-1:0]               drain_slot;
  logic      [    NumCores-1:0][               1:0]               drain_block;
  logic      [    NumCores-1:0]                                   drain_last;
  logic      [    NumCores-1:0][  LanesPerCore-1:0][AccWidth-1:0] drain_data;
  logic      [    NumCores-1:0]                                   drain_contrib;
  logic      [    NumCores-1:0]                                   drain_zero;
  logic      [    NumCores-1:0][    LaneGroups-1:0]               drain_groups;
  logic      [    NumCores-1:0][               2:0]               drain_blocks;
  logic      [    NumCores-1:0][  SegmentWidth-1:0]               drain_segment;
  logic      [    NumCores-1:0][   DegreeWidth-1:0]               drain_degree;
  logic      [    NumCores-1:0][SplitSlotWidth-1:0]               drain_split_slot;
  logic      [    NumCores-1:0]                                   drain_abc_bank;
  abc_addr_t [    NumCores-1:0]                                   drain_abc_addr;
  logic      [    NumCores-1:0]                                   chunk_valid;
  logic      [    NumCores-1:0]                                   chunk_ack;

  // Merge output
  logic                                                           merged_valid;
  logic                                                           merged_ack;
  logic      [             1:0]                                   merged_block;
  logic                                                           merged_last;
  logic      [LanesPerCore-1:0][      AccWidth-1:0]               merged_data;
  logic                                                           merged_contrib;
  logic                                                           merged_zero;
  logic      [  LaneGroups-1:0]                                   merged_groups;
  logic      [             2:0]                                   merged_blocks;
  logic      [SegmentWidth-1:0]                                   merged_segment;
  logic      [ DegreeWidth-1:0]                                   merged_degree;
  logic                                                           merged_abc_bank;
  abc_addr_t                                                      merged_abc_addr;

  // Finalization inputs
  logic      [     Sources-1:0]                                   final_valid;
  logic      [     Sources-1:0]                                   final_ack;
  logic      [     Sources-1:0][  AccSlotWidth-1:0]               final_slot;
  logic      [     Sources-1:0][               1:0]               final_block;
  logic      [     Sources-1:0]                                   final_last;
  logic      [     Sources-1:0][  LanesPerCore-1:0][AccWidth-1:0] final_data;
  logic      [     Sources-1:0]                                   final_contrib;
  logic      [     Sources-1:0]                                   final_zero;
  logic      [     Sources-1:0][    LaneGroups-1:0]               final_groups;
  logic      [     Sources-1:0][               2:0]               final_blocks;
  logic      [     Sources-1:0][  SegmentWidth-1:0]               final_segment;
  logic      [     Sources-1:0][   DegreeWidth-1:0]               final_degree;
  logic      [     Sources-1:0]                                   final_abc_bank;
  abc_addr_t [     Sources-1:0]                                   final_abc_addr;

  logic                                                           release_valid;
  logic      [   CoreWidth-1:0]                                   release_core;
  logic      [AccSlotWidth-1:0]                                   release_slot;
  logic                                                           bias_read;
  logic      [             3:0]                                   bias_block;
  logic      [LanesPerCore-1:0][      AccWidth-1:0]               bias_data;
  logic      [SegmentWidth-1:0]                                   abc_segment;

  logic      [    NumCores-1:0][LaneCountWidth-1:0]               core_lanes;
  logic      [    NumCores-1:0]                                   core_idle;
  logic      [             8:0]                                   lanes_active;
  logic      [             8:0]                                   lanes_active_q;
  logic                                                           merge_idle;
  logic                                                           final_idle;
  agg_op_e                                                        agg_op_q;
  logic      [FeatureWidth-1:0]                                   features_q;
  logic      [  ScaleWidth-1:0]                                   agg_scale_q;
  logic      [  ShiftWidth-1:0]                                   agg_shift_q;
  logic                                                           bias_en_q;
  logic                                                           relu_en_q;

  // Copy the pass control at the boundary, then once more near each core and
  // the rest
  logic                                                           unit_start;
  logic                                                           unit_stop;
  pass_cfg_t                                                      unit_cfg;
  logic                                                           pass_start;
  logic                                                           stop;
  pass_cfg_t                                                      pass_cfg;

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

  // Drop all work on stop and clear pass state on pass start
  assign flush = stop || pass_start;

  // Register the pass settings at pass start
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      agg_op_q    <= AGG_SUM;
      features_q  <= '0;
      agg_scale_q <= '0;
      agg_shift_q <= '0;
      bias_en_q   <= 1'b0;
      relu_en_q   <= 1'b0;
    end else if (pass_start) begin
      agg_op_q    <= pass_cfg.agg_op;
      features_q  <= pass_cfg.features;
      agg_scale_q <= pass_cfg.agg_scale;
      agg_shift_q <= pass_cfg.agg_shift;
      bias_en_q   <= pass_cfg.simd_bias_en;
      relu_en_q   <= pass_cfg.simd_relu_en;
    end
  end

  // Accept every open outside stop, because the scheduler opens only free slots
  assign work.open_ready = !stop;
  assign open            = work.open_valid && work.open_ready;

  for (genvar core = 0; core < NumCores; core++) begin : g_core
    logic core_open;
    logic core_release;
    logic core_en;
    logic core_clk;
    logic core_start;
    logic core_stop;
    logic core_flush;
    // Only the start and stop of the core's copy are read
    /* verilator lint_off UNUSEDSIGNAL */
    pass_cfg_t core_cfg;
    /* verilator lint_on UNUSEDSIGNAL */

    // Per-core clock: an idle core stops and holds its registers. The clock
    // also runs while a pass start or stop passes through the core's copy.
    assign core_open = open && (work.open_core == CoreWidth'(core));
    assign core_release = release_valid && (release_core == CoreWidth'(core));
    assign core_en = !rst_ni || unit_start || unit_stop || core_start || core_stop
        || !core_idle[core] || core_open || beat.valid[core] || core_release;

    gna_clock_gate u_core_gate (
        .clk_i    (clk_i),
        .en_i     (core_en),
        .test_en_i(ctrl.test_mode),
        .clk_o    (core_clk)
    );

    gna_ctrl_pipe #(
        .Stages(CtrlLatency - 1)
    ) u_ctrl_core (
        .clk_i       (core_clk),
        .rst_ni      (rst_ni),
        .pass_start_i(unit_start),
        .stop_i      (unit_stop),
        .cfg_i       (unit_cfg),
        .pass_start_o(core_start),
        .stop_o      (core_stop),
        .cfg_o       (core_cfg)
    );

    assign core_flush = core_stop || core_start;

    gna_simd_core #(
        .GroupLanes(GroupLanes)
    ) u_core (
        .clk_i             (core_clk),
        .rst_ni            (rst_ni),
        .flush_i           (core_flush),
        .agg_op_i          (agg_op_q),
        .features_i        (features_q),
        .open_i            (core_open),
        .open_slot_i       (work.open_slot),
        .open_beats_i      (work.open_beats),
        .open_blocks_i     (work.open_blocks),
        .open_segment_i    (work.open_segment),
        .open_zero_i       (work.open_zero),
        .open_degree_i     (work.open_degree),
        .open_split_i      (work.open_split),
        .open_split_slot_i (work.open_split_slot),
        .open_abc_bank_i   (work.open_abc_bank),
        .open_abc_addr_i   (work.open_abc_addr),
        .beat_valid_i      (beat.valid[core] && !core_stop),
        .beat_slot_i       (beat.slot[core]),
        .beat_block_i      (beat.block[core]),
        .beat_coef_i       (beat.coef[core]),
        .beat_data_i       (beat.data[core]),
        .drain_valid_o     (drain_valid[core]),
        .drain_split_o     (drain_split[core]),
        .drain_ack_i       (drain_ack[core]),
        .drain_slot_o      (drain_slot[core]),
        .drain_block_o     (drain_block[core]),
        .drain_last_o      (drain_last[core]),
        .drain_data_o      (drain_data[core]),
        .drain_contrib_o   (drain_contrib[core]),
        .drain_zero_o      (drain_zero[core]),
        .drain_groups_o    (drain_groups[core]),
        .drain_blocks_o    (drain_blocks[core]),
        .drain_segment_o   (drain_segment[core]),
        .drain_degree_o    (drain_degree[core]),
        .drain_split_slot_o(drain_split_slot[core]),
        .drain_abc_bank_o  (drain_abc_bank[core]),
        .drain_abc_addr_o  (drain_abc_addr[core]),
        .release_i         (core_release),
        .release_slot_i    (release_slot),
        .free_valid_o      (work.free_valid[core]),
        .free_slot_o       (work.free_slot[core]),
        .lanes_o           (core_lanes[core]),
        .idle_o            (core_idle[core])
    );

    // Send chunks to the merge unit and whole units to finalization
    assign chunk_valid[core] = drain_valid[core] && drain_split[core];
    assign final_valid[core] = drain_valid[core] && !drain_split[core];
    assign drain_ack[core]   = chunk_ack[core] || final_ack[core];
  end

  gna_simd_merge #(
      .GroupLanes(GroupLanes)
  ) u_merge (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush),
      .agg_op_i          (agg_op_q),
      .features_i        (features_q),
      .chunk_valid_i     (chunk_valid),
      .chunk_ack_o       (chunk_ack),
      .chunk_block_i     (drain_block),
      .chunk_last_i      (drain_last),
      .chunk_data_i      (drain_data),
      .chunk_contrib_i   (drain_contrib),
      .chunk_zero_i      (drain_zero),
      .chunk_groups_i    (drain_groups),
      .chunk_blocks_i    (drain_blocks),
      .chunk_segment_i   (drain_segment),
      .chunk_degree_i    (drain_degree),
      .chunk_split_slot_i(drain_split_slot),
      .chunk_abc_bank_i  (drain_abc_bank),
      .chunk_abc_addr_i  (drain_abc_addr),
      .retire_valid_o    (work.retire_valid),
      .retire_slot_o     (work.retire_slot),
      .final_valid_i     (work.final_valid && !stop),
      .final_slot_i      (work.final_slot),
      .final_ready_o     (work.final_ready),
      .out_valid_o       (merged_valid),
      .out_ack_i         (merged_ack),
      .out_block_o       (merged_block),
      .out_last_o        (merged_last),
      .out_data_o        (merged_data),
      .out_contrib_o     (merged_contrib),
      .out_zero_o        (merged_zero),
      .out_groups_o      (merged_groups),
      .out_blocks_o      (merged_blocks),
      .out_segment_o     (merged_segment),
      .out_degree_o      (merged_degree),
      .out_abc_bank_o    (merged_abc_bank),
      .out_abc_addr_o    (merged_abc_addr),
      .idle_o            (merge_idle)
  );

  // Gather the finalization sources, the merge unit last
  assign final_valid[NumCores] = merged_valid;
  assign merged_ack            = final_ack[NumCores];
  assign final_slot            = {AccSlotWidth'(0), drain_slot};
  assign final_block           = {merged_block, drain_block};
  assign final_last            = {merged_last, drain_last};
  assign final_data            = {merged_data, drain_data};
  assign final_contrib         = {merged_contrib, drain_contrib};
  assign final_zero            = {merged_zero, drain_zero};
  assign final_groups          = {merged_groups, drain_groups};
  assign final_blocks          = {merged_blocks, drain_blocks};
  assign final_segment         = {merged_segment, drain_segment};
  assign final_degree          = {merged_degree, drain_degree};
  assign final_abc_bank        = {merged_abc_bank, drain_abc_bank};
  assign final_abc_addr        = {merged_abc_addr, drain_abc_addr};

  gna_simd_final #(
      .GroupLanes(GroupLanes)
  ) u_final (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .agg_op_i      (agg_op_q),
      .agg_scale_i   (agg_scale_q),
      .agg_shift_i   (agg_shift_q),
      .bias_en_i     (bias_en_q),
      .relu_en_i     (relu_en_q),
      .in_valid_i    (final_valid),
      .in_ack_o      (final_ack),
      .in_slot_i     (final_slot),
      .in_block_i    (final_block),
      .in_last_i     (final_last),
      .in_data_i     (final_data),
      .in_contrib_i  (final_contrib),
      .in_zero_i     (final_zero),
      .in_groups_i   (final_groups),
      .in_blocks_i   (final_blocks),
      .in_segment_i  (final_segment),
      .in_degree_i   (final_degree),
      .in_abc_bank_i (final_abc_bank),
      .in_abc_addr_i (final_abc_addr),
      .bias_read_o   (bias_read),
      .bias_block_o  (bias_block),
      .bias_data_i   (bias_data),
      .abc_valid_o   (abc_wr.valid),
      .abc_ready_i   (abc_wr.ready),
      .abc_bank_o    (abc_wr.bank),
      .abc_addr_o    (abc_wr.addr),
      .abc_blocks_o  (abc_wr.blocks),
      .abc_data_o    (abc_wr.data),
      .abc_segment_o (abc_segment),
      .release_o     (release_valid),
      .release_core_o(release_core),
      .release_slot_o(release_slot),
      .idle_o        (final_idle)
  );

  gna_simd_bias u_bias (
      .clk_i        (clk_i),
      .write_i      (bias.valid),
      .write_index_i(bias.index),
      .write_data_i (bias.data),
      .read_i       (bias_read),
      .read_block_i (bias_block),
      .read_data_o  (bias_data)
  );

  // Count lanes that accumulated and register the total. The count reaches the counter one
  // cycle later, which it tolerates, since every lane-cycle is still counted once.
  always_comb begin
    lanes_active = '0;
    for (int core = 0; core < NumCores; core++) begin
      lanes_active += 9'(core_lanes[core]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lanes_active_q <= '0;
    end else begin
      lanes_active_q <= lanes_active;
    end
  end

  assign ctrl.perf_lanes_active = lanes_active_q;

  assign ctrl.simd_idle = (core_idle == '1) && merge_idle && final_idle;

endmodule
