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
  localparam int unsigned BiasStage = Stages - 2;
  localparam int unsigned ScaleStage = 5;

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

  logic                                        enable;
  logic     [     Sources-1:0]                 grant;
  logic                                        sel_valid;
  logic                                        take;
  logic     [  RecipWidth-1:0]                 recip;
  source_t  [     Sources-1:0]                 source;
  source_t                                     picked;
  logic     [   CoreWidth-1:0]                 picked_core;
  control_t                                    control;

  logic     [      Stages-1:0]                 valid_q;
  control_t [      Stages-1:0]                 control_q;
  logic     [  LaneGroups-1:0][    Stages-1:0] lane_enable;
  logic     [LanesPerCore-1:0][           7:0] feature;
  logic     [LanesPerCore-1:0][  AccWidth-1:0] bias;
  logic     [  LaneGroups-1:0][ScaleWidth-1:0] scale_q;

  logic     [             3:0]                 bias_block_q;
  logic                                        release_q;
  logic     [   CoreWidth-1:0]                 release_core_q;
  logic     [AccSlotWidth-1:0]                 release_slot_q;

  // Hold the pipeline while the ABC write waits
  assign enable = !abc_valid_o || abc_ready_i;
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

  // Read the bias block one stage ahead of its use
  assign bias_read_o  = enable && valid_q[BiasStage] && bias_en_i;
  assign bias_block_o = bias_block_q;

  // Keep a copy of the bias address for the RAM. It loads only with the bias enabled, so
  // synthesis does not join it with the control register.
  always_ff @(posedge clk_i) begin
    if (enable && valid_q[BiasStage-1] && bias_en_i) begin
      bias_block_q <= {control_q[BiasStage-1].segment[1:0], control_q[BiasStage-1].block};
    end
  end
  assign bias = bias_en_i ? bias_data_i : '0;

  // Copy the scale per lane group, loaded with the operand of its multiply. The copies load
  // with different groups, so they stay apart and each drives the multipliers of one group.
  for (genvar group = 0; group < LaneGroups; group++) begin : g_scale
    always_ff @(posedge clk_i) begin
      if (lane_enable[group][ScaleStage-1]) begin
        scale_q[group] <= agg_scale_i;
      end
    end
  end

  for (genvar lane = 0; lane < LanesPerCore; lane++) begin : g_lane
    gna_simd_requant u_requant (
        .clk_i     (clk_i),
        .enable_i  (lane_enable[lane/GroupLanes]),
        .acc_i     (picked.data[lane]),
        .contrib_i (control.contrib),
        .zero_fix_i(control.zero_fix),
        .recip_i   (recip),
        .scale_i   (scale_q[lane/GroupLanes]),
        .shift_i   (agg_shift_i),
        .bias_i    (bias[lane]),
        .relu_i    (relu_en_i),
        .feature_o (feature[lane])
    );
  end

  // Collect the blocks of a segment and write them in one cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      abc_valid_o <= 1'b0;
    end else if (enable) begin
      abc_valid_o <= valid_q[Stages-1] && control_q[Stages-1].last;
    end
  end

  for (genvar block = 0; block < BlocksPerSegment; block++) begin : g_block
    for (genvar group = 0; group < LaneGroups; group++) begin : g_group
      // Write zero to lanes past the row end
      always_ff @(posedge clk_i) begin
        if (enable && valid_q[Stages-1] && control_q[Stages-1].block == 2'(block)) begin
          abc_data_o[block][group*GroupLanes+:GroupLanes] <=
              control_q[Stages-1].groups[group] ? feature[group*GroupLanes+:GroupLanes] : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable && valid_q[Stages-1] && control_q[Stages-1].last) begin
      abc_bank_o    <= control_q[Stages-1].abc_bank;
      abc_addr_o    <= control_q[Stages-1].abc_addr;
      abc_blocks_o  <= control_q[Stages-1].blocks;
      abc_segment_o <= control_q[Stages-1].segment;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      release_q      <= 1'b0;
      release_core_q <= '0;
      release_slot_q <= '0;
    end else if (enable && valid_q[Stages-1] && control_q[Stages-1].last) begin
      release_q      <= control_q[Stages-1].whole;
      release_core_q <= control_q[Stages-1].core;
      release_slot_q <= control_q[Stages-1].slot;
    end
  end

  // Release the core slot of a whole unit when its write is accepted
  assign release_o      = abc_valid_o && abc_ready_i && release_q;
  assign release_core_o = release_core_q;
  assign release_slot_o = release_slot_q;

  assign idle_o         = (valid_q == '0) && !abc_valid_o;

endmodule
