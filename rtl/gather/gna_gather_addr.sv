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

  localparam int unsigned ByteWidth = 8;
  localparam int unsigned SourceBytes = (SourceWidth + ByteWidth - 1) / ByteWidth;
  localparam int unsigned StrideBytes = 4;
  localparam int unsigned PartWidth = 2 * ByteWidth;
  localparam int unsigned NumRows = 2 * SourceBytes;
  localparam int unsigned NumOperands = NumRows + 2;
  localparam int unsigned LowWidth = RowAddrWidth / 2;
  localparam int unsigned HighWidth = RowAddrWidth - LowWidth;

  typedef logic [PartWidth-1:0] part_t;

  logic [SourceBytes*ByteWidth-1:0] source;
  logic [StrideBytes*ByteWidth-1:0] stride;
  part_t [SourceBytes-1:0][StrideBytes-1:0] part_q;
  logic [SegmentWidth-1:0] segment_q;
  row_addr_t [NumOperands-1:0] operand;
  row_addr_t [NumOperands/2-1:0] sum_q;
  row_addr_t [NumOperands/4-1:0] pair_q;
  logic [LowWidth:0] row_low_q;
  logic [1:0][HighWidth-1:0] high_q;

  assign source = (SourceBytes * ByteWidth)'(source_i);
  assign stride = (StrideBytes * ByteWidth)'(stride_i);

  // Multiply byte by byte
  always_ff @(posedge clk_i) begin
    if (enable_i[0]) begin
      for (int i = 0; i < SourceBytes; i++) begin
        for (int j = 0; j < StrideBytes; j++) begin
          part_q[i][j] <= source[ByteWidth*i+:ByteWidth] * stride[ByteWidth*j+:ByteWidth];
        end
      end
      segment_q <= segment_i;
    end
  end

  // Place the even and odd stride bytes of each source byte side by side, so the rows need no add
  always_comb begin
    for (int i = 0; i < SourceBytes; i++) begin
      operand[2*i]   = RowAddrWidth'({part_q[i][2], part_q[i][0]}) << (ByteWidth * i);
      operand[2*i+1] = RowAddrWidth'({part_q[i][3], part_q[i][1]}) << (ByteWidth * (i + 1));
    end
    operand[NumRows]   = base_i;
    operand[NumRows+1] = RowAddrWidth'({segment_q, 2'b00});
  end

  // Sum the eight operands
  always_ff @(posedge clk_i) begin
    if (enable_i[1]) begin
      for (int k = 0; k < NumOperands / 2; k++) begin
        sum_q[k] <= operand[2*k] + operand[2*k+1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i[2]) begin
      for (int k = 0; k < NumOperands / 4; k++) begin
        pair_q[k] <= sum_q[2*k] + sum_q[2*k+1];
      end
    end
  end

  // Add the last pair, the upper half one stage later with the carry of the lower half
  always_ff @(posedge clk_i) begin
    if (enable_i[3]) begin
      row_low_q <= pair_q[0][LowWidth-1:0] + (LowWidth + 1)'(pair_q[1][LowWidth-1:0]);
      high_q[0] <= pair_q[0][RowAddrWidth-1:LowWidth];
      high_q[1] <= pair_q[1][RowAddrWidth-1:LowWidth];
    end
  end

  assign row_o = {high_q[0] + high_q[1] + HighWidth'(row_low_q[LowWidth]), row_low_q[LowWidth-1:0]};

endmodule
