// Combination array processing element

module gna_comb_pe (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               valid_i,
    input  logic               first_i,
    input  logic               last_i,
    input  logic signed [ 7:0] feature_i,
    input  logic signed [ 7:0] weight_i,
    output logic               valid_o,
    output logic               first_o,
    output logic               last_o,
    output logic signed [ 7:0] feature_o,
    output logic signed [ 7:0] weight_o,
    output logic               done_o,
    output logic signed [31:0] sum_o,
    output logic               enabled_o
);

  logic signed [15:0] product_q;
  logic signed [31:0] acc_q;
  logic done_q;

  // Pass operands and flags on to the neighbours
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      valid_o <= 1'b0;
      first_o <= 1'b0;
      last_o  <= 1'b0;
    end else begin
      valid_o <= valid_i;
      first_o <= valid_i && first_i;
      last_o  <= valid_i && last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      feature_o <= feature_i;
      weight_o  <= weight_i;
      product_q <= feature_i * weight_i;
    end
  end

  // Accumulate, letting the first product of a tile replace the finished sum
  always_ff @(posedge clk_i) begin
    if (valid_o) begin
      acc_q <= first_o ? 32'(product_q) : acc_q + 32'(product_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      done_q <= 1'b0;
    end else begin
      done_q <= valid_o && last_o;
    end
  end

  assign done_o = done_q;
  assign sum_o = acc_q;
  assign enabled_o = valid_i || valid_o;

endmodule
