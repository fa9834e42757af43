// Shared finalization pipeline and ABC write

module gna_simd_final
  import gna_pkg::*;
#(
    parameter int unsigned GroupLanes = 16,
    localparam int unsigned LaneGroups = LanesPerCore / GroupLanes,
    localparam int unsigned Sources = NumCores + 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     flush_i,
    input agg_op_e                  agg_op_i,
    input logic    [ScaleWidth-1:0] agg_scale_i,
    input logic    [ShiftWidth-1:0] agg_shift_i,
    input logic                     bias_en_i,
    input logic                     relu_en_i,

    // Blocks from the cores (whole units) and the merge unit (last source)
    input  logic      [Sources-1:0]                                 in_valid_i,
    output logic      [Sources-1:0]                                 in_ack_o,
    input  logic      [Sources-1:0][AccSlotWidth-1:0]               in_slot_i,
    input  logic      [Sources-1:0][             1:0]               in_block_i,
    input  logic      [Sources-1:0]                                 in_last_i,
    input  logic      [Sources-1:0][LanesPerCore-1:0][AccWidth-1:0] in_data_i,
    input  logic      [Sources-1:0]                                 in_contrib_i,
    input  logic      [Sources-1:0]                                 in_zero_i,
    input  logic      [Sources-1:0][  LaneGroups-1:0]               in_groups_i,
    input  logic      [Sources-1:0][             2:0]               in_blocks_i,
    input  logic      [Sources-1:0][SegmentWidth-1:0]               in_segment_i,
    input  logic      [Sources-1:0][ DegreeWidth-1:0]               in_degree_i,
    input  logic      [Sources-1:0]                                 in_abc_bank_i,
    input  abc_addr_t [Sources-1:0]                                 in_abc_addr_i,

    // Bias buffer
    output logic                                  bias_read_o,
    output logic [             3:0]               bias_block_o,
    input  logic [LanesPerCore-1:0][AccWidth-1:0] bias_data_i,

    // Segment write to the ABC
    output logic                                                    abc_valid_o,
    input  logic                                                    abc_ready_i,
    output logic                                                    abc_bank_o,
    output abc_addr_t                                               abc_addr_o,
    output logic      [                 2:0]                        abc_blocks_o,
    output logic      [BlocksPerSegment-1:0][LanesPerCore-1:0][7:0] abc_data_o,
    output logic      [    SegmentWidth-1:0]                        abc_segment_o,

    // Whole unit written
    output logic                    release_o,
    output logic [   CoreWidth-1:0] release_core_o,
    output logic [AccSlotWidth-1:0] release_slot_o,

    output logic idle_o
);

  localparam int unsigned Stages = 9;
  localparam int unsigned RecipWidth = 17;
  localparam int unsigned BiasStage = Stages - 3;

  typedef struct packed {
    logic [AccSlotWidth-1:0]               slot;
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
  } source_t;

  typedef struct packed {
    logic                    contrib;
    logic                    zero_fix;
    logic [LaneGroups-1:0]   groups;
    logic [1:0]              block;
    logic                    last;
    logic [2:0]              blocks;
    logic [SegmentWidth-1:0] segment;
    logic                    abc_bank;
    abc_addr_t               abc_addr;
    logic                    whole;
    logic [CoreWidth-1:0]    core;
    logic [AccSlotWidth-1:0] slot;
  } control_t;

  typedef struct packed {
    logic [1:0]              block;
    logic                    last;
    logic [2:0]              blocks;
    logic [SegmentWidth-1:0] segment;
    logic                    abc_bank;
    abc_addr_t               abc_addr;
    logic                    whole;
    logic [CoreWidth-1:0]    core;
    logic [AccSlotWidth-1:0] slot;
  } write_t;

  logic                                      enable;
  logic     [     Sources-1:0]               grant;
  logic                                      sel_valid;
  logic                                      take;
  logic     [  RecipWidth-1:0]               recip;
  source_t  [     Sources-1:0]               source;
  source_t                                   picked;
  logic     [   CoreWidth-1:0]               picked_core;
  control_t                                  control;

  logic     [      Stages-1:0]               valid_q;
  control_t [      Stages-1:0]               control_q;
  logic     [  LaneGroups-1:0][  Stages-1:0] lane_enable;
  logic     [LanesPerCore-1:0][         7:0] feature;
  logic     [LanesPerCore-1:0][AccWidth-1:0] bias;
  logic                                      bias_en_q;

  // Block leaving the pipeline, its copy in the skid register, and the ABC write
  logic                                      blocked;
  logic                                      emit;
  write_t                                    emit_control;
  logic     [LanesPerCore-1:0][         7:0] emit_feature;
  logic                                      skid_valid_q;
  write_t                                    skid_control_q;
  logic     [LanesPerCore-1:0][         7:0] skid_feature_q;
  logic                                      write_valid;
  logic                                      write;
  write_t                                    write_control;
  logic     [LanesPerCore-1:0][         7:0] write_feature;

  logic     [             3:0]               bias_block_q;
  logic                                      release_q;
  logic     [   CoreWidth-1:0]               release_core_q;
  logic     [AccSlotWidth-1:0]               release_slot_q;
  logic                                      freed_q;
  logic     [   CoreWidth-1:0]               freed_core_q;
  logic     [AccSlotWidth-1:0]               freed_slot_q;

  // Hold the pipeline while the skid register holds a block. The block that leaves the
  // pipeline while the ABC write waits goes to the skid register, so the hold comes from a
  // register and not from the ABC's ready.
  assign enable = !skid_valid_q;
  assign take   = enable && sel_valid;

  gna_simd_arbiter #(
      .Sources(Sources)
  ) u_arbiter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .accept_i(enable),
      .req_i   (in_valid_i),
      .last_i  (in_last_i),
      .grant_o (grant),
      .valid_o (sel_valid),
      .ack_o   (in_ack_o)
  );

  // Select the granted source
  for (genvar index = 0; index < Sources; index++) begin : g_source
    assign source[index].slot     = in_slot_i[index];
    assign source[index].block    = in_block_i[index];
    assign source[index].last     = in_last_i[index];
    assign source[index].data     = in_data_i[index];
    assign source[index].contrib  = in_contrib_i[index];
    assign source[index].zero     = in_zero_i[index];
    assign source[index].groups   = in_groups_i[index];
    assign source[index].blocks   = in_blocks_i[index];
    assign source[index].segment  = in_segment_i[index];
    assign source[index].degree   = in_degree_i[index];
    assign source[index].abc_bank = in_abc_bank_i[index];
    assign source[index].abc_addr = in_abc_addr_i[index];
  end

  always_comb begin
    picked      = '0;
    picked_core = '0;
    for (int index = 0; index < Sources; index++) begin
      picked = picked | (source[index] & {$bits(source_t) {grant[index]}});
    end
    for (int index = 0; index < NumCores; index++) begin
      picked_core = picked_core | (CoreWidth'(index) & {CoreWidth{grant[index]}});
    end
  end

  // Use the reciprocal only for mean, and 1.0 otherwise
  gna_simd_recip u_recip (
      .degree_i((agg_op_i == AGG_MEAN) ? picked.degree : '0),
      .recip_o (recip)
  );

  always_comb begin
    control.contrib  = picked.contrib;
    control.zero_fix = (agg_op_i == AGG_MAX) && picked.zero;
    control.groups   = picked.groups;
    control.block    = picked.block;
    control.last     = picked.last;
    control.blocks   = picked.blocks;
    control.segment  = picked.segment;
    control.abc_bank = picked.abc_bank;
    control.abc_addr = picked.abc_addr;
    control.whole    = !grant[NumCores];
    control.core     = picked_core;
    control.slot     = picked.slot;
  end

  // Move the control along with the lanes
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      valid_q <= '0;
    end else if (enable) begin
      valid_q <= {valid_q[Stages-2:0], take};
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      control_q[0] <= control;
    end
  end

  for (genvar stage = 1; stage < Stages; stage++) begin : g_control
    always_ff @(posedge clk_i) begin
      if (enable && valid_q[stage-1]) begin
        control_q[stage] <= control_q[stage-1];
      end
    end
  end

  // Enable only lane groups inside the row
  for (genvar group = 0; group < LaneGroups; group++) begin : g_enable
    assign lane_enable[group][0] = take && control.groups[group];
    for (genvar stage = 1; stage < Stages; stage++) begin : g_stage
      assign lane_enable[group][stage] = enable && valid_q[stage-1]
          && control_q[stage-1].groups[group];
    end
  end

  // Copy the bias enable, which holds through the pass, so that the bias read comes from
  // registers alone
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bias_en_q <= 1'b0;
    end else begin
      bias_en_q <= bias_en_i;
    end
  end

  // Read the bias block two stages ahead of its use, since the lanes register it
  assign bias_read_o  = enable && valid_q[BiasStage] && bias_en_q;
  assign bias_block_o = bias_block_q;

  // Keep a copy of the bias address for the RAM. It loads only with the bias enabled, so
  // synthesis does not join it with the control register.
  always_ff @(posedge clk_i) begin
    if (enable && valid_q[BiasStage-1] && bias_en_q) begin
      bias_block_q <= {control_q[BiasStage-1].segment[1:0], control_q[BiasStage-1].block};
    end
  end
  assign bias = bias_en_q ? bias_data_i : '0;

  for (genvar lane = 0; lane < LanesPerCore; lane++) begin : g_lane
    gna_simd_requant u_requant (
        .clk_i     (clk_i),
        .enable_i  (lane_enable[lane/GroupLanes]),
        .acc_i     (picked.data[lane]),
        .contrib_i (control.contrib),
        .zero_fix_i(control.zero_fix),
        .recip_i   (recip),
        .scale_i   (agg_scale_i),
        .shift_i   (agg_shift_i),
        .bias_i    (bias[lane]),
        .relu_i    (relu_en_i),
        .feature_o (feature[lane])
    );
  end

  // Pass a block to the ABC registers unless the ABC write waits
  assign blocked     = abc_valid_o && !abc_ready_i;
  assign emit        = enable && valid_q[Stages-1];
  assign write_valid = skid_valid_q || emit;
  assign write       = write_valid && !blocked;

  // Write zero to lanes past the row end
  for (genvar group = 0; group < LaneGroups; group++) begin : g_emit
    assign emit_feature[group*GroupLanes+:GroupLanes] =
        control_q[Stages-1].groups[group] ? feature[group*GroupLanes+:GroupLanes] : '0;
  end

  assign emit_control.block    = control_q[Stages-1].block;
  assign emit_control.last     = control_q[Stages-1].last;
  assign emit_control.blocks   = control_q[Stages-1].blocks;
  assign emit_control.segment  = control_q[Stages-1].segment;
  assign emit_control.abc_bank = control_q[Stages-1].abc_bank;
  assign emit_control.abc_addr = control_q[Stages-1].abc_addr;
  assign emit_control.whole    = control_q[Stages-1].whole;
  assign emit_control.core     = control_q[Stages-1].core;
  assign emit_control.slot     = control_q[Stages-1].slot;

  assign write_control         = skid_valid_q ? skid_control_q : emit_control;
  assign write_feature         = skid_valid_q ? skid_feature_q : emit_feature;

  // Keep the block that leaves the pipeline while the ABC write waits
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= write_valid && blocked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit && blocked) begin
      skid_control_q <= emit_control;
      skid_feature_q <= emit_feature;
    end
  end

  // Collect the blocks of a segment and write them in one cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      abc_valid_o <= 1'b0;
    end else if (!blocked) begin
      abc_valid_o <= write && write_control.last;
    end
  end

  for (genvar block = 0; block < BlocksPerSegment; block++) begin : g_block
    always_ff @(posedge clk_i) begin
      if (write && write_control.block == 2'(block)) begin
        abc_data_o[block] <= write_feature;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write && write_control.last) begin
      abc_bank_o    <= write_control.abc_bank;
      abc_addr_o    <= write_control.abc_addr;
      abc_blocks_o  <= write_control.blocks;
      abc_segment_o <= write_control.segment;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      release_q      <= 1'b0;
      release_core_q <= '0;
      release_slot_q <= '0;
    end else if (write && write_control.last) begin
      release_q      <= write_control.whole;
      release_core_q <= write_control.core;
      release_slot_q <= write_control.slot;
    end
  end

  // Release the core slot of a whole unit in the cycle after its write is accepted, so
  // that the release comes from a register and not from the ABC's ready
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      freed_q      <= 1'b0;
      freed_core_q <= '0;
      freed_slot_q <= '0;
    end else begin
      freed_q <= abc_valid_o && abc_ready_i && release_q;
      if (abc_valid_o && abc_ready_i) begin
        freed_core_q <= release_core_q;
        freed_slot_q <= release_slot_q;
      end
    end
  end

  assign release_o      = freed_q;
  assign release_core_o = freed_core_q;
  assign release_slot_o = freed_slot_q;

  assign idle_o         = (valid_q == '0) && !abc_valid_o && !skid_valid_q && !freed_q;

endmodule
