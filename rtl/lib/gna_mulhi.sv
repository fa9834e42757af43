// Upper half of a 32x32 product

module gna_mulhi (
    input  logic        clk_i,
    input  logic        enable_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    output logic [31:0] high_o
);

  localparam int unsigned Bytes = 4;
  localparam int unsigned Nibbles = 2 * Bytes;
  localparam int unsigned Columns = 2 * Bytes - 1;

  logic [Bytes-1:0][Nibbles-1:0][11:0] product_q;
  logic [Columns-1:0][17:0] column;
  logic [Columns-1:0][17:0] column_q;
  logic [33:0] low_sum;
  logic [42:0] high_sum;
  logic [9:0] low_carry_q;
  logic [42:0] high_sum_q;
  logic [43:0] total;
  logic [23:0] unused_low_sum;
  logic [11:0] unused_total;
  logic [31:0] high_q;

  // Form the 8x4 partial products. Each operand bit drives many product gates, and an 8x8
  // product does not fit in the cycle behind that load.
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      for (int unsigned i = 0; i < Bytes; i++) begin
        for (int unsigned k = 0; k < Nibbles; k++) begin
          product_q[i][k] <= a_i[8*i+:8] * b_i[4*k+:4];
        end
      end
    end
  end

  // Add the products of equal byte weight
  always_comb begin
    column = '0;
    for (int unsigned i = 0; i < Bytes; i++) begin
      for (int unsigned k = 0; k < Nibbles; k++) begin
        column[i+k/2] = column[i+k/2] + (18'(product_q[i][k]) << (4 * (k % 2)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      column_q <= column;
    end
  end

  // Sum the low three columns and the high four separately
  assign low_sum = {16'd0, column_q[0]} + {8'd0, column_q[1], 8'd0} + {column_q[2], 16'd0};
  assign high_sum = {25'd0, column_q[3]} + {17'd0, column_q[4], 8'd0} +
      {9'd0, column_q[5], 16'd0} + {1'd0, column_q[6], 24'd0};
  assign unused_low_sum = low_sum[23:0];

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      low_carry_q <= low_sum[33:24];
      high_sum_q  <= high_sum;
    end
  end

  // Join the two sums at bit 24 and keep bits 63:32
  assign total = {1'b0, high_sum_q} + {34'd0, low_carry_q};
  assign unused_total = {total[43:40], total[7:0]};

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      high_q <= total[39:8];
    end
  end

  assign high_o = high_q;

endmodule
