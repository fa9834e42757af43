// Split segment merge unit

module gna_simd_merge
  import gna_pkg::*;
#(
    parameter  int unsigned GroupLanes = 16,
    localparam int unsigned LaneGroups = LanesPerCore / GroupLanes
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       flush_i,
    input agg_op_e                    agg_op_i,
    input logic    [FeatureWidth-1:0] features_i,

    // Partial blocks from the cores
    input  logic      [NumCores-1:0]                                   chunk_valid_i,
    output logic      [NumCores-1:0]                                   chunk_ack_o,
    input  logic      [NumCores-1:0][               1:0]               chunk_block_i,
    input  logic      [NumCores-1:0]                                   chunk_last_i,
    input  logic      [NumCores-1:0][  LanesPerCore-1:0][AccWidth-1:0] chunk_data_i,
    input  logic      [NumCores-1:0]                                   chunk_contrib_i,
    input  logic      [NumCores-1:0]                                   chunk_zero_i,
    input  logic      [NumCores-1:0][    LaneGroups-1:0]               chunk_groups_i,
    input  logic      [NumCores-1:0][               2:0]               chunk_blocks_i,
    input  logic      [NumCores-1:0][  SegmentWidth-1:0]               chunk_segment_i,
    input  logic      [NumCores-1:0][   DegreeWidth-1:0]               chunk_degree_i,
    input  logic      [NumCores-1:0][SplitSlotWidth-1:0]               chunk_split_slot_i,
    input  logic      [NumCores-1:0]                                   chunk_abc_bank_i,
    input  abc_addr_t [NumCores-1:0]                                   chunk_abc_addr_i,

    // Split slot control
    output logic                      retire_valid_o,
    output logic [SplitSlotWidth-1:0] retire_slot_o,
    input  logic                      final_valid_i,
    input  logic [SplitSlotWidth-1:0] final_slot_i,
    output logic                      final_ready_o,

    // Merged blocks to finalization
    output logic                                       out_valid_o,
    input  logic                                       out_ack_i,
    output logic      [             1:0]               out_block_o,
    output logic                                       out_last_o,
    output logic      [LanesPerCore-1:0][AccWidth-1:0] out_data_o,
    output logic                                       out_contrib_o,
    output logic                                       out_zero_o,
    output logic      [  LaneGroups-1:0]               out_groups_o,
    output logic      [             2:0]               out_blocks_o,
    output logic      [SegmentWidth-1:0]               out_segment_o,
    output logic      [ DegreeWidth-1:0]               out_degree_o,
    output logic                                       out_abc_bank_o,
    output abc_addr_t                                  out_abc_addr_o,

    output logic idle_o
);

  localparam int unsigned Sources = NumCores + 1;
  localparam int unsigned FinalSource = NumCores;
  localparam int unsigned Entries = SplitSlots * BlocksPerSegment;
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned GroupWidth = GroupLanes * AccWidth;

  typedef logic signed [AccWidth-1:0] acc_t;

  typedef struct packed {
    logic [1:0]                            block;
    logic                                  last;
    logic [LanesPerCore-1:0][AccWidth-1:0] data;
    logic                                  contrib;
    logic                                  zero;
    logic [LaneGroups-1:0]                 groups;
    logic [2:0]                            blocks;
    logic [SegmentWidth-1:0]               segment;
    logic [DegreeWidth-1:0]                degree;
    logic                                  abc_bank;
    abc_addr_t                             abc_addr;
  } out_t;

  // Split slot state
  logic      [    SplitSlots-1:0]                       used_q;
  logic      [    SplitSlots-1:0][BlocksPerSegment-1:0] contrib_q;
  logic      [    SplitSlots-1:0][BlocksPerSegment-1:0] zero_q;
  logic      [    SplitSlots-1:0][                 2:0] blocks_q;
  logic      [    SplitSlots-1:0][    SegmentWidth-1:0] segment_q;
  logic      [    SplitSlots-1:0][     DegreeWidth-1:0] degree_q;
  logic      [    SplitSlots-1:0]                       abc_bank_q;
  abc_addr_t [    SplitSlots-1:0]                       abc_addr_q;

  // Input selection
  logic                                                 enable;
  logic      [       Sources-1:0]                       source_valid;
  logic      [       Sources-1:0]                       source_last;
  logic      [       Sources-1:0]                       source_ack;
  logic      [       Sources-1:0]                       grant;
  logic                                                 take_last;
  logic      [     CoreWidth-1:0]                       chunk_core;
  logic                                                 sel_valid;
  logic                                                 take;
  logic                                                 take_final;
  logic                                                 final_req_q;
  logic      [SplitSlotWidth-1:0]                       final_slot_q;
  logic                                                 final_done_q;
  logic      [               1:0]                       final_block_q;
  logic                                                 final_last;
  logic      [    LaneGroups-1:0]                       final_groups;
  logic      [SplitSlotWidth-1:0]                       take_slot;
  logic      [               1:0]                       take_block;
  logic      [    LaneGroups-1:0]                       take_groups;
  logic      [    EntryWidth-1:0]                       take_entry;

  // Merge stage
  logic                                                 merge_valid_q;
  logic                                                 merge_final_q;
  logic      [SplitSlotWidth-1:0]                       merge_slot_q;
  logic      [               1:0]                       merge_block_q;
  logic                                                 merge_last_q;
  logic                                                 merge_contrib_q;
  logic                                                 merge_zero_q;
  logic      [    LaneGroups-1:0]                       merge_groups_q;
  logic      [               2:0]                       merge_blocks_q;
  logic      [  SegmentWidth-1:0]                       merge_segment_q;
  logic      [   DegreeWidth-1:0]                       merge_degree_q;
  logic                                                 merge_abc_bank_q;
  abc_addr_t                                            merge_abc_addr_q;
  acc_t      [  LanesPerCore-1:0]                       merge_data_q;
  acc_t      [  LanesPerCore-1:0]                       merge_old;
  acc_t      [  LanesPerCore-1:0]                       merge_result;
  acc_t      [  LanesPerCore-1:0]                       written_q;
  logic      [  LanesPerCore-1:0][        AccWidth-1:0] ram_rdata;
  logic                                                 merge_write;
  logic                                                 old_contrib;
  logic                                                 take_contrib;
  logic                                                 merge_old_contrib_q;
  logic                                                 take_written;
  logic      [    LaneGroups-1:0]                       merge_forward_q;
  logic      [    EntryWidth-1:0]                       write_entry_q;

  logic                                                 retire_valid_q;
  logic      [SplitSlotWidth-1:0]                       retire_slot_q;

  // Output and its skid register
  logic                                                 out_free;
  logic                                                 out_move;
  out_t                                                 out_next;
  out_t                                                 out_q;
  logic                                                 skid_valid_q;
  out_t                                                 skid_q;

  // Sources are the four cores and the final read of a split slot
  assign source_valid = {final_req_q, chunk_valid_i};
  assign source_last  = {final_last, chunk_last_i};
  assign chunk_ack_o  = source_ack[NumCores-1:0];
  assign take         = enable && sel_valid;
  assign take_final   = source_ack[FinalSource];
  assign final_last   = (3'(final_block_q) + 3'd1) >= blocks_q[final_slot_q];

  // Register the final request and take it from the register. Accept it in the cycle after
  // its last block is read, so that the ready comes from a register, and take no new request
  // in that cycle, while the scheduler still holds the accepted one.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      final_req_q  <= 1'b0;
      final_done_q <= 1'b0;
    end else begin
      final_done_q <= take_final && final_last;
      if (take_final && final_last) begin
        final_req_q <= 1'b0;
      end else if (final_valid_i && !final_done_q) begin
        final_req_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (final_valid_i && !final_req_q && !final_done_q) begin
      final_slot_q <= final_slot_i;
    end
  end

  assign final_ready_o = final_done_q;

  gna_simd_arbiter #(
      .Sources(Sources)
  ) u_arbiter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .accept_i(enable),
      .req_i   (source_valid),
      .last_i  (source_last),
      .grant_o (grant),
      .valid_o (sel_valid),
      .ack_o   (source_ack)
  );

  gna_simd_lanes #(
      .GroupLanes(GroupLanes)
  ) u_final_lanes (
      .features_i(features_i),
      .segment_i (segment_q[final_slot_q]),
      .block_i   (final_block_q),
      .groups_o  (final_groups)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      final_block_q <= '0;
    end else if (take_final) begin
      final_block_q <= final_last ? '0 : final_block_q + 1'b1;
    end
  end

  // Select the granted core or the final read
  always_comb begin
    take_slot   = grant[FinalSource] ? final_slot_q : '0;
    take_block  = grant[FinalSource] ? final_block_q : '0;
    take_groups = grant[FinalSource] ? final_groups : '0;
    chunk_core  = '0;
    for (int core = 0; core < NumCores; core++) begin
      take_slot   = take_slot | (chunk_split_slot_i[core] & {SplitSlotWidth{grant[core]}});
      take_block  = take_block | (chunk_block_i[core] & {2{grant[core]}});
      take_groups = take_groups | (chunk_groups_i[core] & {LaneGroups{grant[core]}});
      chunk_core  = chunk_core | (CoreWidth'(core) & {CoreWidth{grant[core]}});
    end
  end

  assign take_last  = (grant & source_last) != '0;

  assign take_entry = {take_slot, take_block};

  // Read the buffer entry, one RAM per lane group. A take of the entry being written
  // uses the forwarded sum instead of the read data.
  for (genvar group = 0; group < LaneGroups; group++) begin : g_ram
    gna_ram_1r1w #(
        .Depth(Entries),
        .Width(GroupWidth),
        .SameWordRead(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (merge_write && merge_groups_q[group]),
        .waddr_i(write_entry_q),
        .wdata_i(merge_result[group*GroupLanes+:GroupLanes]),
        .re_i   (take && take_groups[group]),
        .raddr_i(take_entry),
        .rdata_o(ram_rdata[group*GroupLanes+:GroupLanes])
    );
  end

  // Register the taken block
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      merge_valid_q <= 1'b0;
    end else if (enable) begin
      merge_valid_q <= take;
    end
  end

  // Forward the result when the entry is read in the cycle it is written
  assign take_written = merge_write && ({merge_slot_q, merge_block_q} == take_entry);

  always_ff @(posedge clk_i) begin
    if (take) begin
      merge_final_q       <= grant[FinalSource];
      merge_slot_q        <= take_slot;
      merge_block_q       <= take_block;
      merge_groups_q      <= take_groups;
      merge_contrib_q     <= chunk_contrib_i[chunk_core];
      merge_zero_q        <= chunk_zero_i[chunk_core];
      merge_blocks_q      <= chunk_blocks_i[chunk_core];
      merge_segment_q     <= chunk_segment_i[chunk_core];
      merge_degree_q      <= chunk_degree_i[chunk_core];
      merge_abc_bank_q    <= chunk_abc_bank_i[chunk_core];
      merge_abc_addr_q    <= chunk_abc_addr_i[chunk_core];
      merge_last_q        <= take_last;
      merge_old_contrib_q <= take_contrib;
    end
  end

  // Keep the forward select per lane group, each loaded with its group, so that each drives
  // only the lanes of its group
  for (genvar group = 0; group < LaneGroups; group++) begin : g_forward
    always_ff @(posedge clk_i) begin
      if (take && take_groups[group]) begin
        merge_forward_q[group] <= take_written;
      end
    end
  end

  // Keep a copy of the entry for the RAM write address. It loads only for chunks, so
  // synthesis does not join it with the slot and block registers.
  always_ff @(posedge clk_i) begin
    if (take && !grant[FinalSource]) begin
      write_entry_q <= take_entry;
    end
  end

  for (genvar group = 0; group < LaneGroups; group++) begin : g_data
    always_ff @(posedge clk_i) begin
      if (take && !grant[FinalSource] && take_groups[group]) begin
        merge_data_q[group*GroupLanes+:GroupLanes] <=
            chunk_data_i[chunk_core][group*GroupLanes+:GroupLanes];
      end
    end
  end

  // Add or max the partial into the buffer entry
  assign merge_write = enable && merge_valid_q && !merge_final_q;
  assign old_contrib = merge_old_contrib_q;

  // Add or max in halves, so the carry and the compare of the high half do not wait for the
  // low half
  for (genvar lane = 0; lane < LanesPerCore; lane++) begin : g_merge
    acc_t        data;
    acc_t        old;
    logic [16:0] low_sum;
    logic [15:0] high_sum;
    logic [15:0] high_carry_sum;
    logic        high_greater;
    logic        high_equal;
    logic        low_greater;

    assign data            = merge_data_q[lane];
    assign old             = merge_forward_q[lane/GroupLanes] ? written_q[lane] : ram_rdata[lane];
    assign merge_old[lane] = old;
    assign low_sum         = {1'b0, old[15:0]} + {1'b0, data[15:0]};
    assign high_sum        = old[31:16] + data[31:16];
    assign high_carry_sum  = old[31:16] + data[31:16] + 16'd1;
    assign high_greater    = $signed(data[31:16]) > $signed(old[31:16]);
    assign high_equal      = data[31:16] == old[31:16];
    assign low_greater     = data[15:0] > old[15:0];

    always_comb begin
      if (!merge_contrib_q) begin
        merge_result[lane] = old;
      end else if (!old_contrib) begin
        merge_result[lane] = data;
      end else if (agg_op_i == AGG_MAX) begin
        merge_result[lane] = (high_greater || (high_equal && low_greater)) ? data : old;
      end else begin
        merge_result[lane] = {low_sum[16] ? high_carry_sum : high_sum, low_sum[15:0]};
      end
    end
  end

  for (genvar group = 0; group < LaneGroups; group++) begin : g_written
    always_ff @(posedge clk_i) begin
      if (merge_write && merge_groups_q[group]) begin
        written_q[group*GroupLanes+:GroupLanes] <= merge_result[group*GroupLanes+:GroupLanes];
      end
    end
  end

  // Look up the contributed flag at the take, forwarding the update of the merge stage
  always_comb begin
    take_contrib = contrib_q[take_slot][take_block];
    if (merge_valid_q && ({merge_slot_q, merge_block_q} == take_entry)) begin
      take_contrib = !merge_final_q && (old_contrib || merge_contrib_q);
    end
  end

  // Update the flags, OR over chunks and cleared by the final read
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      used_q    <= '0;
      contrib_q <= '0;
      zero_q    <= '0;
    end else if (enable && merge_valid_q) begin
      if (merge_final_q) begin
        contrib_q[merge_slot_q][merge_block_q] <= 1'b0;
        zero_q[merge_slot_q][merge_block_q]    <= 1'b0;
        if (merge_last_q) begin
          used_q[merge_slot_q] <= 1'b0;
        end
      end else begin
        contrib_q[merge_slot_q][merge_block_q] <= old_contrib || merge_contrib_q;
        zero_q[merge_slot_q][merge_block_q] <= zero_q[merge_slot_q][merge_block_q] || merge_zero_q;
        used_q[merge_slot_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_write) begin
      blocks_q[merge_slot_q]   <= merge_blocks_q;
      segment_q[merge_slot_q]  <= merge_segment_q;
      degree_q[merge_slot_q]   <= merge_degree_q;
      abc_bank_q[merge_slot_q] <= merge_abc_bank_q;
      abc_addr_q[merge_slot_q] <= merge_abc_addr_q;
    end
  end

  // Report each chunk once its last block is merged
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      retire_valid_q <= 1'b0;
      retire_slot_q  <= '0;
    end else begin
      retire_valid_q <= merge_write && merge_last_q;
      if (merge_write && merge_last_q) begin
        retire_slot_q <= merge_slot_q;
      end
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_slot_o = retire_slot_q;

  // Hold the merge stage only while the skid register holds a block, so that the hold
  // comes from a register and not from finalization's acknowledge
  assign enable = !skid_valid_q;
  assign out_free = !out_valid_o || out_ack_i;
  assign out_move = enable && merge_valid_q && merge_final_q;

  always_comb begin
    out_next.block    = merge_block_q;
    out_next.last     = merge_last_q;
    out_next.data     = merge_old;
    out_next.contrib  = old_contrib;
    out_next.zero     = zero_q[merge_slot_q][merge_block_q];
    out_next.groups   = merge_groups_q;
    out_next.blocks   = blocks_q[merge_slot_q];
    out_next.segment  = segment_q[merge_slot_q];
    out_next.degree   = degree_q[merge_slot_q];
    out_next.abc_bank = abc_bank_q[merge_slot_q];
    out_next.abc_addr = abc_addr_q[merge_slot_q];
  end

  // Keep a merged block in the skid register while finalization holds the output
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      out_valid_o  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_o <= skid_valid_q || out_move;
      end
      skid_valid_q <= (skid_valid_q || out_move) && !out_free;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_move && !out_free) begin
      skid_q <= out_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && (skid_valid_q || out_move)) begin
      out_q <= skid_valid_q ? skid_q : out_next;
    end
  end

  assign out_block_o = out_q.block;
  assign out_last_o = out_q.last;
  assign out_data_o = out_q.data;
  assign out_contrib_o = out_q.contrib;
  assign out_zero_o = out_q.zero;
  assign out_groups_o = out_q.groups;
  assign out_blocks_o = out_q.blocks;
  assign out_segment_o = out_q.segment;
  assign out_degree_o = out_q.degree;
  assign out_abc_bank_o = out_q.abc_bank;
  assign out_abc_addr_o = out_q.abc_addr;

  assign idle_o = (used_q == '0) && !merge_valid_q && !out_valid_o && !skid_valid_q
      && !retire_valid_q && !final_req_q && !final_done_q;

endmodule
