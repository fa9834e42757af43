// Finalization of one lane

module gna_simd_requant
  import gna_pkg::*;
#(
    localparam int unsigned Stages = 9,
    localparam int unsigned RecipWidth = 17
) (
    input  logic                         clk_i,
    input  logic        [    Stages-1:0] enable_i,
    input  logic signed [  AccWidth-1:0] acc_i,
    input  logic                         contrib_i,
    input  logic                         zero_fix_i,
    input  logic        [RecipWidth-1:0] recip_i,
    input  logic        [ScaleWidth-1:0] scale_i,
    input  logic        [ShiftWidth-1:0] shift_i,
    input  logic signed [  AccWidth-1:0] bias_i,
    input  logic                         relu_i,
    output logic signed [           7:0] feature_o
);

  localparam int unsigned Half = 16;
  localparam int unsigned AvgWidth = AccWidth + 1;
  localparam int unsigned LowPartWidth = 25;
  localparam int unsigned HighPartWidth = 26;
  localparam int unsigned LowSumWidth = 33;
  localparam int unsigned HighSumWidth = 35;
  localparam int unsigned ProductWidth = 52;
  localparam int unsigned ShiftedWidth = 64;
  localparam int unsigned QuotWidth = AccWidth + 2;
  localparam int unsigned SumWidth = QuotWidth + 2;

  localparam logic signed [QuotWidth-1:0] QuotMax = {1'b0, {(QuotWidth - 1) {1'b1}}};
  localparam logic signed [QuotWidth-1:0] QuotMin = {1'b1, {(QuotWidth - 1) {1'b0}}};

  typedef logic [LowPartWidth-1:0] low_part_t;
  typedef logic signed [HighPartWidth-1:0] high_part_t;
  typedef logic [LowSumWidth-1:0] low_sum_t;
  typedef logic signed [HighSumWidth-1:0] high_sum_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  logic                           drop;
  logic signed [    AccWidth-1:0] fixed;
  logic signed [    AccWidth-1:0] acc_q;
  logic        [  RecipWidth-1:0] recip_q;
  logic        [  ScaleWidth-1:0] scale_q;
  logic        [  ShiftWidth-1:0] shift_q;
  logic signed [    AccWidth-1:0] bias_q;
  logic                           relu_q;
  low_part_t                      mean_part_q       [2];
  high_part_t                     mean_part_high_q  [2];
  low_sum_t                       mean_low_q;
  high_sum_t                      mean_high_q;
  product_t                       mean_q;
  logic                           mean_round;
  logic signed [    AvgWidth-1:0] avg_q;
  low_part_t                      scaled_part_q     [2];
  high_part_t                     scaled_part_high_q[2];
  low_sum_t                       scaled_low_q;
  high_sum_t                      scaled_high_q;
  product_t                       scaled_q;
  logic signed [ShiftedWidth-1:0] extended;
  logic signed [ShiftedWidth-1:0] shifted;
  logic        [ShiftedWidth-1:0] below_mask;
  logic        [  ShiftWidth-1:0] shift_below;
  logic                           scaled_round;
  logic signed [   QuotWidth-1:0] quot_q;
  logic                           round_q;
  logic signed [    SumWidth-1:0] sum;
  logic signed [             7:0] saturated;

  // Apply the max zero fix-up and register the accumulator
  assign drop  = !contrib_i || (zero_fix_i && acc_i < 0);
  assign fixed = drop ? '0 : acc_i;

  // Keep a copy of the reciprocal in each lane, cleared with the accumulator. The copies
  // differ between lanes, so synthesis keeps them apart and no copy drives the multipliers
  // of a whole lane group.
  always_ff @(posedge clk_i) begin
    if (enable_i[0]) begin
      acc_q   <= fixed;
      recip_q <= drop ? '0 : recip_i;
    end
  end

  // Multiply by the reciprocal as four 16 x 8 partial products
  always_ff @(posedge clk_i) begin
    if (enable_i[1]) begin
      mean_part_q[0] <= low_part_t'(acc_q[Half-1:0]) * low_part_t'(recip_q[7:0]);
      mean_part_q[1] <= low_part_t'(acc_q[Half-1:0]) * low_part_t'(recip_q[RecipWidth-1:8]);
      mean_part_high_q[0] <= high_part_t'($signed(
          acc_q[AccWidth-1:Half]
      )) * high_part_t'($signed(
          {1'b0, recip_q[7:0]}
      ));
      mean_part_high_q[1] <= high_part_t'($signed(
          acc_q[AccWidth-1:Half]
      )) * high_part_t'($signed(
          {1'b0, recip_q[RecipWidth-1:8]}
      ));
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i[2]) begin
      mean_low_q  <= low_sum_t'(mean_part_q[0]) + (low_sum_t'(mean_part_q[1]) << 8);
      mean_high_q <= high_sum_t'(mean_part_high_q[0]) + (high_sum_t'(mean_part_high_q[1]) <<< 8);
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i[3]) begin
      mean_q <= (product_t'(mean_high_q) <<< Half) + product_t'($signed({1'b0, mean_low_q}));
    end
  end

  // Round half to even after the mean shift
  assign mean_round = mean_q[Half-1] && ((mean_q[Half-2:0] != '0) || mean_q[Half]);

  always_ff @(posedge clk_i) begin
    if (enable_i[4]) begin
      avg_q <= AvgWidth'(mean_q >>> Half) + AvgWidth'($signed({1'b0, mean_round}));
    end
  end

  // Copy the scale with the operand of its multiply, so that it arrives from a register in
  // the lane
  always_ff @(posedge clk_i) begin
    if (enable_i[4]) begin
      scale_q <= scale_i;
    end
  end

  // Multiply by the scale as four partial products
  always_ff @(posedge clk_i) begin
    if (enable_i[5]) begin
      scaled_part_q[0] <= low_part_t'(avg_q[Half-1:0]) * low_part_t'(scale_q[7:0]);
      scaled_part_q[1] <= low_part_t'(avg_q[Half-1:0]) * low_part_t'(scale_q[ScaleWidth-1:8]);
      scaled_part_high_q[0] <= high_part_t'($signed(
          avg_q[AvgWidth-1:Half]
      )) * high_part_t'($signed(
          {1'b0, scale_q[7:0]}
      ));
      scaled_part_high_q[1] <= high_part_t'($signed(
          avg_q[AvgWidth-1:Half]
      )) * high_part_t'($signed(
          {1'b0, scale_q[ScaleWidth-1:8]}
      ));
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i[6]) begin
      scaled_low_q <= low_sum_t'(scaled_part_q[0]) + (low_sum_t'(scaled_part_q[1]) << 8);
      scaled_high_q <= high_sum_t'(scaled_part_high_q[0])
          + (high_sum_t'(scaled_part_high_q[1]) <<< 8);
    end
  end

  // Copy the shift with the product that it shifts
  always_ff @(posedge clk_i) begin
    if (enable_i[7]) begin
      scaled_q <= (product_t'(scaled_high_q) <<< Half) + product_t'($signed({1'b0, scaled_low_q}));
      shift_q  <= shift_i;
    end
  end

  // Shift with round half to even. Quotients beyond 34 bits saturate whatever the bias is,
  // so they are clamped to keep the bias adder narrow.
  assign extended = ShiftedWidth'(scaled_q);
  assign shifted = extended >>> shift_q;
  assign shift_below = shift_q - 1'b1;
  assign below_mask = (ShiftedWidth'(1) << shift_below) - 1'b1;
  assign scaled_round = (shift_q != '0) && extended[shift_below]
      && (((extended & below_mask) != '0) || shifted[0]);

  always_ff @(posedge clk_i) begin
    if (enable_i[8]) begin
      if (shifted > ShiftedWidth'(QuotMax)) begin
        quot_q <= QuotMax;
      end else if (shifted < ShiftedWidth'(QuotMin)) begin
        quot_q <= QuotMin;
      end else begin
        quot_q <= QuotWidth'(shifted);
      end
      round_q <= scaled_round;
      bias_q  <= bias_i;
      relu_q  <= relu_i;
    end
  end

  // Add the bias with the rounding carry, saturate and apply ReLU, all from registers of the
  // lane
  assign sum = SumWidth'(quot_q) + SumWidth'(bias_q) + SumWidth'($signed({1'b0, round_q}));

  always_comb begin
    if (sum > SumWidth'(127)) begin
      saturated = 8'sd127;
    end else if (sum < -SumWidth'(128)) begin
      saturated = -8'sd128;
    end else begin
      saturated = 8'(sum);
    end
  end

  assign feature_o = (relu_q && saturated < 0) ? 8'sd0 : saturated;

endmodule
