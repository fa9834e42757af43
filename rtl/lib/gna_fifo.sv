// Synchronous FIFO with first-word fall-through

module gna_fifo
  import gna_ram_pkg::*;
#(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  push_i,
    input  logic [     Width-1:0] wdata_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output logic [     Width-1:0] rdata_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  // Keep small FIFOs in flip-flops and larger ones in a RAM
  if (Depth * Width > MaxRegisterBits) begin : g_ram
    gna_fifo_ram #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .push_i (push_i),
        .wdata_i(wdata_i),
        .full_o (full_o),
        .pop_i  (pop_i),
        .rdata_o(rdata_o),
        .empty_o(empty_o),
        .count_o(count_o)
    );
  end else begin : g_flops
    localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

    logic [Width-1:0] data_q[Depth];
    logic [PtrWidth-1:0] wptr_q;
    logic [PtrWidth-1:0] rptr_q;
    logic [CountWidth-1:0] count_q;
    logic push;
    logic pop;

    assign full_o = (count_q == CountWidth'(Depth));
    assign empty_o = (count_q == '0);
    assign count_o = count_q;
    assign push = push_i && (!full_o || pop_i);
    assign pop = pop_i && !empty_o;
    assign rdata_o = data_q[rptr_q];

    // Pointers and occupancy
    always_ff @(posedge clk_i) begin
      if (!rst_ni || flush_i) begin
        wptr_q  <= '0;
        rptr_q  <= '0;
        count_q <= '0;
      end else begin
        if (push) begin
          wptr_q <= (wptr_q == LastPtr) ? '0 : wptr_q + 1'b1;
        end
        if (pop) begin
          rptr_q <= (rptr_q == LastPtr) ? '0 : rptr_q + 1'b1;
        end
        if (push && !pop) begin
          count_q <= count_q + 1'b1;
        end else if (pop && !push) begin
          count_q <= count_q - 1'b1;
        end
      end
    end

    // Storage
    always_ff @(posedge clk_i) begin
      if (push) begin
        data_q[wptr_q] <= wdata_i;
      end
    end
  end

endmodule
