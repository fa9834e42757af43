// One-read one-write macro model

module gna_gl_regfile #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    Width-1:0] wdata_in,
    input  logic [    Width-1:0] wmask_in,
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    Width-1:0] rdata_out
);

  logic [Width-1:0] mem          [Depth];
  logic [Width-1:0] written_bits;
  logic             read;
  logic             same_word;

  // Bits a write in this cycle may change, X where the mask or enable is unknown
  assign written_bits = (wen_in === 1'b0) ? '0 : (wen_in === 1'b1) ? wmask_in : 'x;

  assign read = ren_in === 1'b1 && !$isunknown(raddr_in);
  assign same_word = wen_in !== 1'b0 && ($isunknown(waddr_in) || waddr_in == raddr_in);

  // Write the masked bits, spoiling them where the address, enable or mask is unknown
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ($isunknown(waddr_in)) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          mem[i] <= mem[i] & ~written_bits | {Width{1'bx}} & written_bits;
        end
      end else begin
        for (int unsigned b = 0; b < Width; b++) begin
          if (written_bits[b] === 1'b1) mem[waddr_in][b] <= wdata_in[b];
          else if (written_bits[b] !== 1'b0) mem[waddr_in][b] <= 1'bx;
        end
      end
    end
  end

  // Register read data. A bit written in the same cycle reads X, and the output is
  // undefined after any edge without a read, so it turns X then.
  always @(posedge rclk) begin
    if (read) begin
      for (int unsigned b = 0; b < Width; b++) begin
        rdata_out[b] <= (same_word && written_bits[b] !== 1'b0) ? 1'bx : mem[raddr_in][b];
      end
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
