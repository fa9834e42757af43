// Gather row address pipeline

module gna_gather_addr
  import gna_pkg::*;
  import gna_gather_pkg::*;
#(
    localparam int unsigned StrideWidth = 32 - $clog2(BlockBytes)
) (
    input  logic                         clk_i,
    input  logic      [             3:0] enable_i,
    input  logic      [ SourceWidth-1:0] source_i,
    input  logic      [SegmentWidth-1:0] segment_i,
    input  logic      [ StrideWidth-1:0] stride_i,
    input  row_addr_t                    base_i,
    output row_addr_t                    row_o
);

  localparam int unsigned SourceHalf = SourceWidth / 2;
  localparam int unsigned StrideHalf = StrideWidth / 2;
  localparam int unsigned ProductWidth = SourceHalf + StrideHalf;

  logic [ProductWidth-1:0] low_low_q;
  logic [SegmentWidth-1:0] segment_q;
  logic [ProductWidth-1:0] low_high_q;
  logic [ProductWidth-1:0] high_low_q;
  logic [ProductWidth-1:0] high_high_q;
  row_addr_t sum_low_q;
  row_addr_t sum_high_q;
  row_addr_t product_q;
  localparam int unsigned LowWidth = RowAddrWidth / 2;
  localparam int unsigned HighWidth = RowAddrWidth - LowWidth;

  logic [LowWidth:0] row_low_q;
  logic [HighWidth-1:0] base_high_q;
  logic [HighWidth-1:0] product_high_q;

  // Form the partial products, about 12x13 bits each
  always_ff @(posedge clk_i) begin
    if (enable_i[0]) begin
      low_low_q   <= source_i[SourceHalf-1:0] * stride_i[StrideHalf-1:0];
      low_high_q  <= source_i[SourceHalf-1:0] * stride_i[StrideWidth-1:StrideHalf];
      high_low_q  <= source_i[SourceWidth-1:SourceHalf] * stride_i[StrideHalf-1:0];
      high_high_q <= source_i[SourceWidth-1:SourceHalf] * stride_i[StrideWidth-1:StrideHalf];
      segment_q   <= segment_i;
    end
  end

  // Add the pairs and the segment's first block
  always_ff @(posedge clk_i) begin
    if (enable_i[1]) begin
      sum_low_q <= RowAddrWidth'(low_low_q) + (RowAddrWidth'(low_high_q) << StrideHalf)
          + RowAddrWidth'({segment_q, 2'b00});
      sum_high_q <= (RowAddrWidth'(high_low_q) << SourceHalf)
          + (RowAddrWidth'(high_high_q) << (SourceHalf + StrideHalf));
    end
  end

  // Complete the product
  always_ff @(posedge clk_i) begin
    if (enable_i[2]) begin
      product_q <= sum_low_q + sum_high_q;
    end
  end

  // Add the array base, the upper half one stage later with the carry of the lower half
  always_ff @(posedge clk_i) begin
    if (enable_i[3]) begin
      row_low_q      <= base_i[LowWidth-1:0] + product_q[LowWidth-1:0];
      base_high_q    <= base_i[RowAddrWidth-1:LowWidth];
      product_high_q <= product_q[RowAddrWidth-1:LowWidth];
    end
  end

  assign row_o = {
    base_high_q + product_high_q + HighWidth'(row_low_q[LowWidth]), row_low_q[LowWidth-1:0]
  };

endmodule
