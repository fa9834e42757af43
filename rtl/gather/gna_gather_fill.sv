// Window fill buffer of one bank

module gna_gather_fill
  import gna_pkg::*;
  import gna_gather_pkg::*;
#(
    parameter int unsigned Depth = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      flush_i,
    input win_addr_t slot_mask_i,

    // Live fill, dropped when the buffer is full
    input  logic      push_i,
    input  win_addr_t push_addr_i,
    input  beat_t     push_data_i,
    output logic      drop_o,

    // Retag of a slot
    input logic      retag_i,
    input win_addr_t retag_addr_i,

    // Bank write in a cycle without a hit read
    input  logic  bank_busy_i,
    output logic  write_o,
    output line_t write_line_o,
    output beat_t write_data_o,
    output logic  pop_o,
    output logic  empty_o
);

  logic full;
  logic empty;
  logic pop;
  logic [CountWidth-1:0] count;
  logic [Depth-1:0] live_q;
  win_addr_t addr_q[Depth];
  logic [Depth-1:0] killed;
  logic [Depth:0] live_next;
  win_addr_t addr_next[Depth+1];
  logic head_live;

  // Hold the data in order
  gna_fifo #(
      .Width(BeatWidth),
      .Depth(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i && !full),
      .wdata_i(push_data_i),
      .full_o (full),
      .pop_i  (pop),
      .rdata_o(write_data_o),
      .empty_o(empty),
      .count_o(count)
  );

  // Compare every held fill with the retagged slot
  for (genvar i = 0; i < Depth; i++) begin : g_entry
    assign killed[i] = retag_i && ((addr_q[i] ^ retag_addr_i) & slot_mask_i) == '0;
  end

  // Entries as seen from the next cycle, the one past the end empty
  assign live_next = {1'b0, live_q & ~killed};
  for (genvar i = 0; i < Depth; i++) begin : g_next
    assign addr_next[i] = addr_q[i];
  end
  assign addr_next[Depth] = '0;

  // Write a live head when the bank is free and discard a dead one at once
  assign head_live = live_q[0] && !killed[0];
  assign write_o = !empty && head_live && !bank_busy_i;
  assign pop = !empty && (!head_live || !bank_busy_i);

  // Keep address and live bit beside the data, head at index 0
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      live_q <= '0;
      for (int i = 0; i < Depth; i++) begin
        addr_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Depth; i++) begin
        logic [CountWidth-1:0] position;
        position = CountWidth'(i) + CountWidth'(pop);
        if (push_i && !full && count - CountWidth'(pop) == CountWidth'(i)) begin
          live_q[i] <= 1'b1;
          addr_q[i] <= push_addr_i;
        end else begin
          live_q[i] <= live_next[position];
          addr_q[i] <= addr_next[position];
        end
      end
    end
  end

  assign drop_o = push_i && full;
  assign write_line_o = addr_q[0][WinAddrWidth-1:BankWidth];
  assign pop_o = pop;
  assign empty_o = empty;

endmodule
