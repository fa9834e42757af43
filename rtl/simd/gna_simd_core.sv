// SIMD aggregation core

module gna_simd_core
  import gna_pkg::*;
#(
    parameter int unsigned GroupLanes = 16,
    localparam int unsigned LaneGroups = LanesPerCore / GroupLanes,
    localparam int unsigned LaneCountWidth = $clog2(LanesPerCore + 1)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       flush_i,
    input agg_op_e                    agg_op_i,
    input logic    [FeatureWidth-1:0] features_i,

    // Work unit opened in a slot
    input logic                           open_i,
    input logic      [  AccSlotWidth-1:0] open_slot_i,
    input logic      [ ExpBeatsWidth-1:0] open_beats_i,
    input logic      [               2:0] open_blocks_i,
    input logic      [  SegmentWidth-1:0] open_segment_i,
    input logic      [               3:0] open_zero_i,
    input logic      [   DegreeWidth-1:0] open_degree_i,
    input logic                           open_split_i,
    input logic      [SplitSlotWidth-1:0] open_split_slot_i,
    input logic                           open_abc_bank_i,
    input abc_addr_t                      open_abc_addr_i,

    // Feature beat
    input logic                     beat_valid_i,
    input logic  [AccSlotWidth-1:0] beat_slot_i,
    input logic  [             1:0] beat_block_i,
    input coef_t                    beat_coef_i,
    input beat_t                    beat_data_i,

    // Blocks of completed slots
    output logic                                         drain_valid_o,
    output logic                                         drain_split_o,
    input  logic                                         drain_ack_i,
    output logic      [  AccSlotWidth-1:0]               drain_slot_o,
    output logic      [               1:0]               drain_block_o,
    output logic                                         drain_last_o,
    output logic      [  LanesPerCore-1:0][AccWidth-1:0] drain_data_o,
    output logic                                         drain_contrib_o,
    output logic                                         drain_zero_o,
    output logic      [    LaneGroups-1:0]               drain_groups_o,
    output logic      [               2:0]               drain_blocks_o,
    output logic      [  SegmentWidth-1:0]               drain_segment_o,
    output logic      [   DegreeWidth-1:0]               drain_degree_o,
    output logic      [SplitSlotWidth-1:0]               drain_split_slot_o,
    output logic                                         drain_abc_bank_o,
    output abc_addr_t                                    drain_abc_addr_o,

    // Slot release
    input  logic                    release_i,
    input  logic [AccSlotWidth-1:0] release_slot_i,
    output logic                    free_valid_o,
    output logic [AccSlotWidth-1:0] free_slot_o,

    // Status
    output logic [LaneCountWidth-1:0] lanes_o,
    output logic                      idle_o
);

  localparam int unsigned ProductWidth = 8 + CoefWidth;
  localparam int unsigned Words = AccSlots * BlocksPerSegment;
  localparam int unsigned WordWidth = $clog2(Words);
  localparam logic [AccSlotWidth-1:0] LastSlot = AccSlotWidth'(AccSlots - 1);

  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [2*8-1:0] part_t;

  // Slot state
  logic      [    AccSlots-1:0]                       active_q;
  logic      [    AccSlots-1:0]                       done_q;
  logic      [    AccSlots-1:0]                       pending_q;
  logic      [    AccSlots-1:0][   ExpBeatsWidth-1:0] count_q;
  logic      [    AccSlots-1:0][   ExpBeatsWidth-1:0] expected_q;
  logic      [    AccSlots-1:0][BlocksPerSegment-1:0] contrib_q;
  logic      [    AccSlots-1:0][                 2:0] blocks_q;
  logic      [    AccSlots-1:0][    SegmentWidth-1:0] segment_q;
  logic      [    AccSlots-1:0][                 3:0] zero_q;
  logic      [    AccSlots-1:0][     DegreeWidth-1:0] degree_q;
  logic      [    AccSlots-1:0]                       split_q;
  logic      [    AccSlots-1:0][  SplitSlotWidth-1:0] split_slot_q;
  logic      [    AccSlots-1:0]                       abc_bank_q;
  abc_addr_t [    AccSlots-1:0]                       abc_addr_q;

  // Accumulator RAM copies
  logic      [  LaneGroups-1:0]                       acc_write;
  logic      [   WordWidth-1:0]                       acc_write_word;
  logic      [  LaneGroups-1:0]                       acc_read;
  logic      [   WordWidth-1:0]                       acc_read_word;
  logic      [LanesPerCore-1:0][        AccWidth-1:0] acc_rdata;
  logic      [  LaneGroups-1:0]                       drain_read;
  logic      [   WordWidth-1:0]                       drain_read_word;

  // Beat pipeline
  logic                                               beat_valid_q;
  logic      [AccSlotWidth-1:0]                       beat_slot_q;
  logic      [             1:0]                       beat_block_q;
  coef_t                                              beat_coef_q;
  logic      [LanesPerCore-1:0][                 7:0] beat_data_q;
  logic      [  LaneGroups-1:0]                       beat_groups;
  logic      [  LaneGroups-1:0]                       beat_groups_q;
  logic                                               part_valid_q;
  logic      [AccSlotWidth-1:0]                       part_slot_q;
  logic      [             1:0]                       part_block_q;
  logic      [  LaneGroups-1:0]                       part_groups_q;
  part_t     [LanesPerCore-1:0]                       part_low_q;
  part_t     [LanesPerCore-1:0]                       part_high_q;
  logic      [   WordWidth-1:0]                       beat_word;
  logic                                               beat_first;
  logic                                               near_add;
  logic                                               near_sum;
  logic                                               near_write;
  logic      [  LaneGroups-1:0]                       part_first_q;
  logic      [  LaneGroups-1:0]                       part_from_add_q;
  logic      [  LaneGroups-1:0]                       part_from_sum_q;
  logic      [  LaneGroups-1:0]                       part_from_saved_q;
  acc_t      [LanesPerCore-1:0]                       saved_q;
  logic                                               add_valid_q;
  logic      [AccSlotWidth-1:0]                       add_slot_q;
  logic      [             1:0]                       add_block_q;
  logic      [  LaneGroups-1:0]                       add_groups_q;
  logic      [  LaneGroups-1:0]                       add_first_q;
  product_t  [LanesPerCore-1:0]                       product_q;
  acc_t      [LanesPerCore-1:0]                       old_q;
  logic                                               add_en;
  logic                                               add_done;
  acc_t      [LanesPerCore-1:0]                       add_sum;
  logic                                               sum_valid_q;
  logic                                               sum_done_q;
  logic      [AccSlotWidth-1:0]                       sum_slot_q;
  logic      [             1:0]                       sum_block_q;
  logic      [  LaneGroups-1:0]                       sum_groups_q;
  acc_t      [LanesPerCore-1:0]                       sum_q;

  // Drain
  logic                                               point_active_q;
  logic      [AccSlotWidth-1:0]                       point_slot_q;
  logic      [             1:0]                       point_block_q;
  logic                                               point_last;
  logic                                               point_load;
  logic                                               point_advance;
  logic      [  LaneGroups-1:0]                       point_groups;
  logic      [    AccSlots-1:0]                       drain_candidates;
  logic      [AccSlotWidth-1:0]                       drain_turn_q;
  logic      [AccSlotWidth-1:0]                       drain_pick;
  logic                                               drain_take;
  logic                                               free_take;
  logic      [    AccSlots-1:0]                       free_clear;
  logic      [    AccSlots-1:0]                       free_set;

  // Register the incoming beat
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_i;
    end
  end

  gna_simd_lanes #(
      .GroupLanes(GroupLanes)
  ) u_beat_lanes (
      .features_i(features_i),
      .segment_i (segment_q[beat_slot_i]),
      .block_i   (beat_block_i),
      .groups_o  (beat_groups)
  );

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      beat_slot_q   <= beat_slot_i;
      beat_block_q  <= beat_block_i;
      beat_coef_q   <= beat_coef_i;
      beat_groups_q <= beat_groups;
    end
  end

  for (genvar group = 0; group < LaneGroups; group++) begin : g_beat
    always_ff @(posedge clk_i) begin
      if (beat_valid_i && beat_groups[group]) begin
        beat_data_q[group*GroupLanes+:GroupLanes] <=
            beat_data_i[BeatWidth/LaneGroups*group+:BeatWidth/LaneGroups];
      end
    end
  end

  // Multiply features by the two coefficient bytes
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= beat_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      part_slot_q   <= beat_slot_q;
      part_block_q  <= beat_block_q;
      part_groups_q <= beat_groups_q;
    end
  end

  for (genvar lane = 0; lane < LanesPerCore; lane++) begin : g_part
    always_ff @(posedge clk_i) begin
      if (beat_valid_q && beat_groups_q[lane/GroupLanes]) begin
        part_low_q[lane] <= part_t'($signed(beat_data_q[lane])) * part_t'(beat_coef_q[7:0]);
        part_high_q[lane] <= part_t'($signed(
            beat_data_q[lane]
        )) * part_t'($signed(
            beat_coef_q[CoefWidth-1:8]
        ));
      end
    end
  end

  // Find where the old sum of the block comes from, reading the word while the product is
  // formed. The beat one ahead of the same block gives its sum from the add stage and the beat
  // two ahead its registered sum. The beat three ahead is written in this cycle, so its sum is
  // saved instead of reading the word while it is written.
  assign beat_word  = {beat_slot_q, beat_block_q};
  assign beat_first = !contrib_q[beat_slot_q][beat_block_q];
  assign near_add   = part_valid_q && ({part_slot_q, part_block_q} == beat_word);
  assign near_sum   = add_en && ({add_slot_q, add_block_q} == beat_word);
  assign near_write = sum_valid_q && ({sum_slot_q, sum_block_q} == beat_word);

  // Keep the selects per lane group, each loaded with its group, so that each drives only the
  // lanes of its group
  for (genvar group = 0; group < LaneGroups; group++) begin : g_select
    always_ff @(posedge clk_i) begin
      if (beat_valid_q && beat_groups_q[group]) begin
        part_first_q[group]      <= beat_first;
        part_from_add_q[group]   <= near_add;
        part_from_sum_q[group]   <= !near_add && near_sum;
        part_from_saved_q[group] <= !near_add && !near_sum && near_write;
      end
    end
  end

  for (genvar group = 0; group < LaneGroups; group++) begin : g_saved
    always_ff @(posedge clk_i) begin
      if (beat_valid_q && beat_groups_q[group] && near_write) begin
        saved_q[group*GroupLanes+:GroupLanes] <= sum_q[group*GroupLanes+:GroupLanes];
      end
    end
  end

  // Read the word only for a later beat of the block without a nearer source
  assign acc_read_word = beat_word;

  for (genvar group = 0; group < LaneGroups; group++) begin : g_acc_read
    assign acc_read[group] = beat_valid_q && beat_groups_q[group] && !beat_first && !near_add
        && !near_sum && !near_write;
  end

  // Sum the product and register the old sum from its source
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      add_valid_q <= 1'b0;
    end else begin
      add_valid_q <= part_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      add_slot_q   <= part_slot_q;
      add_block_q  <= part_block_q;
      add_groups_q <= part_groups_q;
    end
  end

  for (genvar group = 0; group < LaneGroups; group++) begin : g_first
    always_ff @(posedge clk_i) begin
      if (part_valid_q && part_groups_q[group]) begin
        add_first_q[group] <= part_first_q[group];
      end
    end
  end

  for (genvar lane = 0; lane < LanesPerCore; lane++) begin : g_old
    localparam int unsigned Group = lane / GroupLanes;

    always_ff @(posedge clk_i) begin
      if (part_valid_q && part_groups_q[Group]) begin
        product_q[lane] <= product_t'(part_low_q[lane]) + (product_t'(part_high_q[lane]) <<< 8);
      end
    end

    always_ff @(posedge clk_i) begin
      if (part_valid_q && part_groups_q[Group] && !part_first_q[Group]) begin
        if (part_from_add_q[Group]) begin
          old_q[lane] <= add_sum[lane];
        end else if (part_from_sum_q[Group]) begin
          old_q[lane] <= sum_q[lane];
        end else if (part_from_saved_q[Group]) begin
          old_q[lane] <= saved_q[lane];
        end else begin
          old_q[lane] <= acc_rdata[lane];
        end
      end
    end
  end

  // Add or max into the slot block
  assign add_en   = add_valid_q && active_q[add_slot_q];
  assign add_done = (count_q[add_slot_q] + 1'b1) == expected_q[add_slot_q];

  // Add or max in halves, so the carry and the compare of the high half do not wait for the
  // low half. Back-to-back beats to one block close a loop from the old sum register through
  // the adder into its own input select in one cycle.
  for (genvar lane = 0; lane < LanesPerCore; lane++) begin : g_add
    acc_t        product;
    acc_t        old;
    logic [16:0] low_sum;
    logic [15:0] high_sum;
    logic [15:0] high_carry_sum;
    logic        high_greater;
    logic        high_equal;
    logic        low_greater;

    assign product        = acc_t'(product_q[lane]);
    assign old            = old_q[lane];
    assign low_sum        = {1'b0, old[15:0]} + {1'b0, product[15:0]};
    assign high_sum       = old[31:16] + product[31:16];
    assign high_carry_sum = old[31:16] + product[31:16] + 16'd1;
    assign high_greater   = $signed(product[31:16]) > $signed(old[31:16]);
    assign high_equal     = product[31:16] == old[31:16];
    assign low_greater    = product[15:0] > old[15:0];

    always_comb begin
      if (add_first_q[lane/GroupLanes]) begin
        add_sum[lane] = product;
      end else if (agg_op_i == AGG_MAX) begin
        add_sum[lane] = (high_greater || (high_equal && low_greater)) ? product : old;
      end else begin
        add_sum[lane] = {low_sum[16] ? high_carry_sum : high_sum, low_sum[15:0]};
      end
    end
  end

  // Register the sum, then write it to the slot block
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= add_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (add_en) begin
      sum_done_q   <= add_done;
      sum_slot_q   <= add_slot_q;
      sum_block_q  <= add_block_q;
      sum_groups_q <= add_groups_q;
    end
  end

  for (genvar group = 0; group < LaneGroups; group++) begin : g_sum
    always_ff @(posedge clk_i) begin
      if (add_en && add_groups_q[group]) begin
        sum_q[group*GroupLanes+:GroupLanes] <= add_sum[group*GroupLanes+:GroupLanes];
      end
    end
  end

  // Write the sum to both copies, one read by the beats and one by the drain. Lane groups
  // past the row's end keep their macros idle in both.
  assign acc_write_word = {sum_slot_q, sum_block_q};

  for (genvar group = 0; group < LaneGroups; group++) begin : g_acc_write
    assign acc_write[group] = sum_valid_q && sum_groups_q[group];
  end

  gna_ram_1r1w #(
      .Depth   (Words),
      .Width   (LanesPerCore * AccWidth),
      .Groups  (LaneGroups),
      .HoldRead(1'b0)
  ) u_acc_ram (
      .clk_i  (clk_i),
      .we_i   (acc_write),
      .waddr_i(acc_write_word),
      .wdata_i(sum_q),
      .re_i   (acc_read),
      .raddr_i(acc_read_word),
      .rdata_o(acc_rdata)
  );

  // Hold the drain copy's read data as the drain output until the next block is read
  gna_ram_1r1w #(
      .Depth (Words),
      .Width (LanesPerCore * AccWidth),
      .Groups(LaneGroups)
  ) u_drain_ram (
      .clk_i  (clk_i),
      .we_i   (acc_write),
      .waddr_i(acc_write_word),
      .wdata_i(sum_q),
      .re_i   (drain_read),
      .raddr_i(drain_read_word),
      .rdata_o(drain_data_o)
  );

  // Track opens, beat counts and completion. A slot completes in the cycle its last sum is
  // written, not at its last beat, so the drain never reads a word before its final write.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      active_q  <= '0;
      done_q    <= '0;
      count_q   <= '0;
      contrib_q <= '0;
    end else begin
      if (add_en) begin
        count_q[add_slot_q] <= count_q[add_slot_q] + 1'b1;
        if (add_done) begin
          active_q[add_slot_q] <= 1'b0;
        end
      end
      if (beat_valid_q) begin
        contrib_q[beat_slot_q][beat_block_q] <= 1'b1;
      end
      if (sum_valid_q && sum_done_q) begin
        done_q[sum_slot_q] <= 1'b1;
      end
      if (point_load && point_last) begin
        done_q[point_slot_q] <= 1'b0;
      end
      if (open_i) begin
        active_q[open_slot_i]  <= (open_beats_i != '0);
        done_q[open_slot_i]    <= (open_beats_i == '0);
        count_q[open_slot_i]   <= '0;
        contrib_q[open_slot_i] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_i) begin
      expected_q[open_slot_i]   <= open_beats_i;
      blocks_q[open_slot_i]     <= open_blocks_i;
      segment_q[open_slot_i]    <= open_segment_i;
      zero_q[open_slot_i]       <= open_zero_i;
      degree_q[open_slot_i]     <= open_degree_i;
      split_q[open_slot_i]      <= open_split_i;
      split_slot_q[open_slot_i] <= open_split_slot_i;
      abc_bank_q[open_slot_i]   <= open_abc_bank_i;
      abc_addr_q[open_slot_i]   <= open_abc_addr_i;
    end
  end

  // Pick the next completed slot after the last one picked
  always_comb begin
    drain_candidates = done_q;
    if (point_active_q) begin
      drain_candidates[point_slot_q] = 1'b0;
    end
  end

  always_comb begin
    logic [AccSlotWidth-1:0] index;
    logic                    found;
    drain_pick = drain_turn_q;
    index      = drain_turn_q;
    found      = 1'b0;
    for (int unsigned step = 0; step < AccSlots; step++) begin
      index = (index == LastSlot) ? '0 : index + 1'b1;
      if (!found && drain_candidates[index]) begin
        drain_pick = index;
        found      = 1'b1;
      end
    end
  end

  // Step a registered pointer through the blocks of the slot being drained
  assign point_last    = (3'(point_block_q) + 3'd1) >= blocks_q[point_slot_q];
  assign point_load    = point_active_q && (!drain_valid_o || drain_ack_i);
  assign point_advance = !point_active_q || (point_load && point_last);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      point_active_q <= 1'b0;
      point_slot_q   <= '0;
      point_block_q  <= '0;
      drain_turn_q   <= LastSlot;
    end else if (point_advance) begin
      point_active_q <= (drain_candidates != '0);
      point_block_q  <= '0;
      if (drain_candidates != '0) begin
        point_slot_q <= drain_pick;
        drain_turn_q <= drain_pick;
      end
    end else if (point_load) begin
      point_block_q <= point_block_q + 1'b1;
    end
  end

  gna_simd_lanes #(
      .GroupLanes(GroupLanes)
  ) u_drain_lanes (
      .features_i(features_i),
      .segment_i (segment_q[point_slot_q]),
      .block_i   (point_block_q),
      .groups_o  (point_groups)
  );

  // Read the pointed block if it has beats, its sums all written
  assign drain_read_word = {point_slot_q, point_block_q};

  for (genvar group = 0; group < LaneGroups; group++) begin : g_drain_read
    assign drain_read[group] = point_load && point_groups[group]
        && contrib_q[point_slot_q][point_block_q];
  end

  // Register the pointed block's fields as the drain output
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      drain_valid_o <= 1'b0;
    end else if (!drain_valid_o || drain_ack_i) begin
      drain_valid_o <= point_active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (point_load) begin
      drain_split_o      <= split_q[point_slot_q];
      drain_slot_o       <= point_slot_q;
      drain_block_o      <= point_block_q;
      drain_last_o       <= point_last;
      drain_contrib_o    <= contrib_q[point_slot_q][point_block_q];
      drain_zero_o       <= zero_q[point_slot_q][point_block_q];
      drain_groups_o     <= point_groups;
      drain_blocks_o     <= blocks_q[point_slot_q];
      drain_segment_o    <= segment_q[point_slot_q];
      drain_degree_o     <= degree_q[point_slot_q];
      drain_split_slot_o <= split_slot_q[point_slot_q];
      drain_abc_bank_o   <= abc_bank_q[point_slot_q];
      drain_abc_addr_o   <= abc_addr_q[point_slot_q];
    end
  end

  assign drain_take = drain_valid_o && drain_ack_i;

  // Free chunks once drained and whole units once written, one slot per cycle
  always_comb begin
    free_set = '0;
    if (drain_take && drain_last_o && drain_split_o) begin
      free_set[drain_slot_o] = 1'b1;
    end
    if (release_i) begin
      free_set[release_slot_i] = 1'b1;
    end
  end

  always_comb begin
    free_slot_o = '0;
    for (int slot = AccSlots - 1; slot >= 0; slot--) begin
      if (pending_q[slot]) begin
        free_slot_o = AccSlotWidth'(slot);
      end
    end
  end

  assign free_valid_o = (pending_q != '0);
  assign free_take    = free_valid_o;

  always_comb begin
    free_clear = '0;
    free_clear[free_slot_o] = free_take;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~free_clear) | free_set;
    end
  end

  // Report lanes that accumulated and whether anything is held
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      lanes_o <= '0;
    end else begin
      lanes_o <= add_en ? LaneCountWidth'(GroupLanes * $countones(add_groups_q)) : '0;
    end
  end

  assign idle_o = (active_q == '0) && (done_q == '0) && (pending_q == '0) && !beat_valid_q
      && !part_valid_q && !add_valid_q && !sum_valid_q && !point_active_q && !drain_valid_o;

endmodule
