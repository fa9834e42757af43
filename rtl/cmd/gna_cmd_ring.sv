// Descriptor ring registers

module gna_cmd_ring
  import gna_pkg::*;
#(
    // Descriptor size in bytes, as a power of two
    parameter int unsigned DescShift = 8,
    parameter logic [ApbAddrWidth-1:0] BaseLoOffset = 12'h014,
    parameter logic [ApbAddrWidth-1:0] BaseHiOffset = 12'h018,
    parameter logic [ApbAddrWidth-1:0] SizeOffset = 12'h01C,
    parameter logic [ApbAddrWidth-1:0] TailOffset = 12'h024
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     write_i,
    input  logic  [ApbAddrWidth-1:0] addr_i,
    input  logic  [ApbDataWidth-1:0] wdata_i,
    // The base and size stay fixed while a descriptor is in hand
    input  logic                     busy_i,
    // One cycle: step the head past the descriptor in hand
    input  logic                     advance_i,
    output logic  [ApbDataWidth-1:0] base_lo_o,
    output logic  [ApbDataWidth-1:0] base_hi_o,
    output logic  [            15:0] size_o,
    output logic  [            15:0] head_o,
    output logic  [            15:0] tail_o,
    output logic                     empty_o,
    output logic                     pending_o,
    output addr_t                    fetch_addr_o
);

  localparam int unsigned HiWidth = AddrWidth - 32;

  logic [AddrWidth-1:DescShift] base_q;
  logic [15:0] size_q;
  logic [15:0] head_q;
  logic [15:0] tail_q;

  // Host writes
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      base_q <= '0;
      size_q <= '0;
      tail_q <= '0;
    end else if (write_i) begin
      unique case (addr_i)
        BaseLoOffset: if (!busy_i) base_q[31:DescShift] <= wdata_i[31:DescShift];
        BaseHiOffset: if (!busy_i) base_q[AddrWidth-1:32] <= wdata_i[HiWidth-1:0];
        SizeOffset: if (!busy_i) size_q <= wdata_i[15:0];
        TailOffset: tail_q <= wdata_i[15:0];
        default: ;
      endcase
    end
  end

  // Step the head, wrapping after the last descriptor
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (advance_i) begin
      head_q <= (head_q == size_q - 16'd1) ? '0 : head_q + 16'd1;
    end
  end

  assign base_lo_o = {base_q[31:DescShift], DescShift'(0)};
  assign base_hi_o = {(ApbDataWidth - HiWidth)'(0), base_q[AddrWidth-1:32]};
  assign size_o = size_q;
  assign head_o = head_q;
  assign tail_o = tail_q;
  assign empty_o = (head_q == tail_q);
  assign pending_o = (size_q != '0) && (head_q != tail_q);
  assign fetch_addr_o = {base_q, DescShift'(0)} + AddrWidth'({head_q, DescShift'(0)});

endmodule
