// Post-processing lane of one array column

module gna_comb_lane
  import gna_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  bias_en_i,
    input  logic                  relu_en_i,
    // Parameters of the column block now leaving the array
    input  logic [          31:0] bias_i,
    input  logic [ScaleWidth-1:0] scale_i,
    input  logic [ShiftWidth-1:0] shift_i,
    // Column result bus
    input  logic                  valid_i,
    input  logic                  first_i,
    input  logic [          31:0] sum_i,
    output logic                  valid_o,
    output logic                  first_o,
    output logic [           7:0] data_o
);

  localparam int unsigned ProdWidth = 32 + ScaleWidth + 1;
  localparam int unsigned PartWidth = 8 + ScaleWidth;
  localparam int unsigned HalfWidth = ScaleWidth + 17;
  localparam int unsigned Stages = 8;
  localparam int unsigned Half = 16;

  logic        [          31:0]                      bias_q;
  logic        [ScaleWidth-1:0]                      scale_q;
  logic        [ShiftWidth-1:0]                      shift_q;
  logic        [          31:0]                      bias;
  logic        [ScaleWidth-1:0]                      scale;
  logic        [ShiftWidth-1:0]                      shift;

  logic        [    Stages-1:0]                      valid_q;
  logic        [    Stages-1:0]                      first_q;

  logic        [          31:0]                      s0_sum_q;
  logic        [          31:0]                      s0_bias_q;
  logic        [ScaleWidth-1:0]                      s0_scale_q;
  logic        [ShiftWidth-1:0]                      s0_shift_q;
  logic        [          31:0]                      s1_value_q;
  logic        [ScaleWidth-1:0]                      s1_scale_q;
  logic        [ShiftWidth-1:0]                      s1_shift_q;
  logic        [           2:0][          1:0][15:0] s2_part_q;
  logic        [           1:0][         16:0]       s2_top_q;
  logic        [ShiftWidth-1:0]                      s2_shift_q;
  logic        [           2:0][PartWidth-1:0]       s3_row_q;
  logic signed [   PartWidth:0]                      s3_top_q;
  logic        [ShiftWidth-1:0]                      s3_shift_q;
  logic        [          31:0]                      s4_low_q;
  logic signed [ HalfWidth-1:0]                      s4_high_q;
  logic        [ShiftWidth-1:0]                      s4_shift_q;
  logic signed [ ProdWidth-1:0]                      s5_prod_q;
  logic        [ShiftWidth-1:0]                      s5_shift_q;
  logic signed [          63:0]                      s6_quot_q;
  logic                                              s6_up_q;
  logic        [           7:0]                      s7_data_q;

  // Take the new column block's parameters with its first result
  assign bias  = first_i ? bias_i : bias_q;
  assign scale = first_i ? scale_i : scale_q;
  assign shift = first_i ? shift_i : shift_q;

  always_ff @(posedge clk_i) begin
    if (valid_i && first_i) begin
      bias_q  <= bias_i;
      scale_q <= scale_i;
      shift_q <= shift_i;
    end
  end

  // Stage valid and first flags
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      valid_q <= '0;
      first_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
      first_q <= {first_q[Stages-2:0], valid_i && first_i};
    end
  end

  // Register the sum with its parameters
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s0_sum_q   <= sum_i;
      s0_bias_q  <= bias_en_i ? bias : 32'd0;
      s0_scale_q <= scale;
      s0_shift_q <= shift;
    end
  end

  // Add the bias in halves, the high half for either carry of the low half
  logic [  Half:0] value_low;
  logic [Half-1:0] value_high;
  logic [Half-1:0] value_high_carry;

  assign value_low = {1'b0, s0_sum_q[Half-1:0]} + {1'b0, s0_bias_q[Half-1:0]};
  assign value_high = s0_sum_q[31:Half] + s0_bias_q[31:Half];
  assign value_high_carry = s0_sum_q[31:Half] + s0_bias_q[31:Half] + Half'(1);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s1_value_q <= {value_low[Half] ? value_high_carry : value_high, value_low[Half-1:0]};
      s1_scale_q <= s0_scale_q;
      s1_shift_q <= s0_shift_q;
    end
  end

  // Multiply each byte of the value by each byte of the scale
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 2; j++) begin
          s2_part_q[i][j] <= s1_value_q[8*i+:8] * s1_scale_q[8*j+:8];
        end
      end
      for (int j = 0; j < 2; j++) begin
        s2_top_q[j] <= $signed(s1_value_q[31:24]) * $signed({1'b0, s1_scale_q[8*j+:8]});
      end
      s2_shift_q <= s1_shift_q;
    end
  end

  // Combine the scale bytes
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int i = 0; i < 3; i++) begin
        s3_row_q[i] <= PartWidth'(s2_part_q[i][0]) + (PartWidth'(s2_part_q[i][1]) << 8);
      end
      s3_top_q <= (PartWidth + 1)'($signed(
          s2_top_q[0]
      )) + ((PartWidth + 1)'($signed(
          s2_top_q[1]
      )) <<< 8);
      s3_shift_q <= s2_shift_q;
    end
  end

  // Combine the bytes into halves
  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      s4_low_q   <= 32'(s3_row_q[0]) + (32'(s3_row_q[1]) << 8);
      s4_high_q  <= HalfWidth'($signed({1'b0, s3_row_q[2]})) + (HalfWidth'(s3_top_q) <<< 8);
      s4_shift_q <= s3_shift_q;
    end
  end

  // Combine the halves
  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      s5_prod_q  <= {s4_high_q + HalfWidth'($signed({1'b0, s4_low_q[31:16]})), s4_low_q[15:0]};
      s5_shift_q <= s4_shift_q;
    end
  end

  // Shift right and find the rounding increment
  logic signed [63:0] prod_ext;
  logic        [63:0] below_mask;
  logic               round_bit;
  logic               sticky;
  logic signed [63:0] quotient;

  always_comb begin
    prod_ext   = 64'(s5_prod_q);
    quotient   = prod_ext >>> s5_shift_q;
    below_mask = ~(64'hFFFF_FFFF_FFFF_FFFF << s5_shift_q);
    round_bit  = (s5_shift_q != '0) && prod_ext[s5_shift_q-1'b1];
    sticky     = |(prod_ext & (below_mask >> 1));
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      s6_quot_q <= quotient;
      s6_up_q   <= round_bit && (sticky || quotient[0]);
    end
  end

  // Round, saturate and apply ReLU
  logic       above;
  logic       at_max;
  logic       below;
  logic [7:0] rounded;
  logic [7:0] result;

  always_comb begin
    above   = !s6_quot_q[63] && (|s6_quot_q[62:7]);
    at_max  = !s6_quot_q[63] && !(|s6_quot_q[62:7]) && (&s6_quot_q[6:0]);
    below   = s6_quot_q[63] && !(&s6_quot_q[62:7]);
    rounded = s6_quot_q[7:0] + {7'd0, s6_up_q};
    if (above || at_max) begin
      result = 8'h7F;
    end else if (below) begin
      result = 8'h80;
    end else begin
      result = rounded;
    end
    if (relu_en_i && result[7]) begin
      result = 8'h00;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[6]) begin
      s7_data_q <= result;
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign first_o = first_q[Stages-1];
  assign data_o  = s7_data_q;

endmodule
