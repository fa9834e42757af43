// Hit beat staging of one core

module gna_gather_stage
  import gna_pkg::*;
  import gna_gather_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Up to one hit beat per bank
    input  logic    [WindowBanks-1:0] push_i,
    input  staged_t [WindowBanks-1:0] push_beat_i,
    output logic    [WindowBanks-1:0] pop_bank_o,

    // One beat per cycle unless a miss beat takes the core
    input  logic    hold_i,
    output logic    pop_o,
    output staged_t pop_beat_o,
    output logic    empty_o
);

  logic [WindowBanks-1:0] empty;
  logic [WindowBanks-1:0] pop;
  staged_t [WindowBanks-1:0] head;
  logic [BankWidth-1:0] turn_q;
  logic [BankWidth-1:0] pick;
  logic pick_valid;

  // Queue the beats of each bank; credits at the request port keep a queue from filling
  for (genvar k = 0; k < WindowBanks; k++) begin : g_bank
    gna_fifo #(
        .Width($bits(staged_t)),
        .Depth(Depth)
    ) u_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush_i),
        .push_i (push_i[k]),
        .wdata_i(push_beat_i[k]),
        /* verilator lint_off PINCONNECTEMPTY */
        .full_o (),
        /* verilator lint_on PINCONNECTEMPTY */
        .pop_i  (pop[k]),
        .rdata_o(head[k]),
        .empty_o(empty[k]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Pick the next nonempty queue in turn
  always_comb begin
    pick = turn_q;
    pick_valid = 1'b0;
    for (int i = WindowBanks - 1; i >= 0; i--) begin
      logic [BankWidth-1:0] candidate;
      candidate = turn_q + BankWidth'(i);
      if (!empty[candidate]) begin
        pick = candidate;
        pick_valid = 1'b1;
      end
    end
  end

  assign pop_o = pick_valid && !hold_i;
  for (genvar k = 0; k < WindowBanks; k++) begin : g_pop
    assign pop[k] = pop_o && pick == BankWidth'(k);
  end

  // Advance the turn past the queue served
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      turn_q <= '0;
    end else if (pop_o) begin
      turn_q <= pick + 1'b1;
    end
  end

  assign pop_bank_o = pop;
  assign pop_beat_o = head[pick];
  assign empty_o = &empty;

endmodule
