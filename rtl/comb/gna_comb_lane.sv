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

  logic        [            31:0] bias_q;
  logic        [  ScaleWidth-1:0] scale_q;
  logic        [  ShiftWidth-1:0] shift_q;
  logic        [            31:0] bias;
  logic        [  ScaleWidth-1:0] scale;
  logic        [  ShiftWidth-1:0] shift;

  logic        [             4:0] valid_q;
  logic        [             4:0] first_q;

  logic        [            31:0] s1_value_q;
  logic        [  ScaleWidth-1:0] s1_scale_q;
  logic        [  ShiftWidth-1:0] s1_shift_q;
  logic        [2*ScaleWidth-1:0] s2_low_q;
  logic signed [ ScaleWidth+16:0] s2_high_q;
  logic        [  ShiftWidth-1:0] s2_shift_q;
  logic signed [   ProdWidth-1:0] s3_prod_q;
  logic        [  ShiftWidth-1:0] s3_shift_q;
  logic signed [            63:0] s4_quot_q;
  logic                           s4_up_q;
  logic        [             7:0] s5_data_q;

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
      valid_q <= {valid_q[3:0], valid_i};
      first_q <= {first_q[3:0], valid_i && first_i};
    end
  end

  // Add the bias
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_value_q <= sum_i + (bias_en_i ? bias : 32'd0);
      s1_scale_q <= scale;
      s1_shift_q <= shift;
    end
  end

  // Multiply by the scale in two halves
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_low_q   <= s1_value_q[15:0] * s1_scale_q;
      s2_high_q  <= $signed(s1_value_q[31:16]) * $signed({1'b0, s1_scale_q});
      s2_shift_q <= s1_shift_q;
    end
  end

  // Combine the halves
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      s3_prod_q <= {
        s2_high_q + (ScaleWidth + 17)'($signed({1'b0, s2_low_q[31:16]})), s2_low_q[15:0]
      };
      s3_shift_q <= s2_shift_q;
    end
  end

  // Shift right and find the rounding increment
  logic signed [63:0] prod_ext;
  logic        [63:0] below_mask;
  logic               round_bit;
  logic               sticky;
  logic signed [63:0] quotient;

  always_comb begin
    prod_ext   = 64'(s3_prod_q);
    quotient   = prod_ext >>> s3_shift_q;
    below_mask = ~(64'hFFFF_FFFF_FFFF_FFFF << s3_shift_q);
    round_bit  = (s3_shift_q != '0) && prod_ext[s3_shift_q-1'b1];
    sticky     = |(prod_ext & (below_mask >> 1));
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      s4_quot_q <= quotient;
      s4_up_q   <= round_bit && (sticky || quotient[0]);
    end
  end

  // Round, saturate and apply ReLU
  logic       above;
  logic       at_max;
  logic       below;
  logic [7:0] rounded;
  logic [7:0] result;

  always_comb begin
    above   = !s4_quot_q[63] && (|s4_quot_q[62:7]);
    at_max  = !s4_quot_q[63] && !(|s4_quot_q[62:7]) && (&s4_quot_q[6:0]);
    below   = s4_quot_q[63] && !(&s4_quot_q[62:7]);
    rounded = s4_quot_q[7:0] + {7'd0, s4_up_q};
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
    if (valid_q[3]) begin
      s5_data_q <= result;
    end
  end

  assign valid_o = valid_q[4];
  assign first_o = first_q[4];
  assign data_o  = s5_data_q;

endmodule
