// Hit beat staging of all cores

module gna_gather_stage
  import gna_pkg::*;
  import gna_gather_pkg::*;
#(
    parameter int unsigned Depth = 8,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Hit banks of a lookup one cycle ahead of its beats, all for one core
    input logic    [WindowBanks-1:0] next_push_i,
    input logic    [  CoreWidth-1:0] next_core_i,
    input staged_t [WindowBanks-1:0] push_beat_i,

    // Read one beat per core unless a miss beat takes the core in the next cycle, one core at most
    input logic [NumCores-1:0] hold_i,

    // Beats read in the cycle before, with their queues
    output logic    [NumCores-1:0][WindowBanks-1:0] popped_o,
    output logic    [NumCores-1:0]                  valid_o,
    output staged_t [NumCores-1:0]                  beat_o,
    output logic                                    empty_o
);

  localparam int unsigned RamAddrWidth = CoreWidth + PtrWidth;
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  logic [NumCores-1:0][WindowBanks-1:0][CountWidth-1:0] count_q;
  logic [NumCores-1:0][WindowBanks-1:0][PtrWidth-1:0] wptr_q;
  logic [NumCores-1:0][WindowBanks-1:0][PtrWidth-1:0] wptr_next;
  logic [NumCores-1:0][WindowBanks-1:0][PtrWidth-1:0] rptr_q;
  logic [NumCores-1:0][WindowBanks-1:0] push_q;
  logic [WindowBanks-1:0] bank_push_q;
  logic [WindowBanks-1:0][RamAddrWidth-1:0] write_addr_q;
  logic [NumCores-1:0][WindowBanks-1:0] filled_q;
  logic [NumCores-1:0][WindowBanks-1:0] grant;
  logic [NumCores-1:0][WindowBanks-1:0] pop;
  logic [NumCores-1:0][WindowBanks-1:0] pop_q;
  logic [NumCores-1:0][BankWidth-1:0] turn_q;
  logic [BankWidth-1:0] diagonal_q;
  logic [WindowBanks-1:0][CoreWidth-1:0] bank_turn_q;
  logic [NumCores:0][NumCores-1:0][WindowBanks-1:0] case_grant;
  logic [NumCores:0][WindowBanks-1:0] case_read;
  logic [NumCores:0][WindowBanks-1:0][RamAddrWidth-1:0] case_addr;
  logic [NumCores:0] select;
  logic [WindowBanks-1:0] read;
  logic [WindowBanks-1:0][RamAddrWidth-1:0] read_addr;
  staged_t [WindowBanks-1:0] read_data;

  // Advance the write pointers past this cycle's beats
  for (genvar c = 0; c < NumCores; c++) begin : g_write
    for (genvar k = 0; k < WindowBanks; k++) begin : g_bank
      assign wptr_next[c][k] = !push_q[c][k] ? wptr_q[c][k]
          : (wptr_q[c][k] == LastPtr) ? '0 : wptr_q[c][k] + 1'b1;
    end
  end

  // Register the writes of the next cycle, their addresses from flip-flops only, so the
  // core number of the lookup does not fan out to the RAM inputs
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      push_q      <= '0;
      bank_push_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        push_q[c] <= next_push_i & {WindowBanks{next_core_i == CoreWidth'(c)}};
      end
      bank_push_q <= next_push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < WindowBanks; k++) begin
      write_addr_q[k] <= {next_core_i, wptr_next[next_core_i][k]};
    end
  end

  // Match cores to banks once for each core that a miss beat may hold and once with none held.
  // At most one miss beat arrives per cycle, and the hold only selects among these matches, so
  // the matching does not wait for it.
  for (genvar h = 0; h <= NumCores; h++) begin : g_case
    always_comb begin
      logic [WindowBanks-1:0] taken;
      logic [NumCores-1:0] served;
      logic [NumCores-1:0][WindowBanks-1:0] ask;
      taken = '0;
      served = '0;
      ask = '0;
      case_grant[h] = '0;

      // Serve each core from its bank of this cycle, the banks rotating over the cores
      for (int c = 0; c < NumCores; c++) begin
        logic [BankWidth-1:0] bank;
        bank = BankWidth'(c) + diagonal_q;
        if (c != h && filled_q[c][bank]) begin
          case_grant[h][c][bank] = 1'b1;
          taken[bank] = 1'b1;
          served[c] = 1'b1;
        end
      end

      // Let each other core ask for its next free nonempty bank after the bank it last read
      for (int c = 0; c < NumCores; c++) begin
        logic [BankWidth-1:0] bank;
        logic found;
        bank  = '0;
        found = 1'b0;
        for (int j = WindowBanks - 1; j >= 0; j--) begin
          logic [BankWidth-1:0] candidate;
          candidate = turn_q[c] + BankWidth'(j);
          if (filled_q[c][candidate] && !taken[candidate]) begin
            bank  = candidate;
            found = 1'b1;
          end
        end
        ask[c][bank] = found && c != h && !served[c];
      end

      // Give each free bank to the next asking core after the core it last served
      for (int k = 0; k < WindowBanks; k++) begin
        logic [CoreWidth-1:0] core;
        logic found;
        core  = '0;
        found = 1'b0;
        for (int j = NumCores - 1; j >= 0; j--) begin
          logic [CoreWidth-1:0] candidate;
          candidate = bank_turn_q[k] + CoreWidth'(j);
          if (ask[candidate][k]) begin
            core  = candidate;
            found = 1'b1;
          end
        end
        case_grant[h][core][k] |= found;
      end
    end

    // Address each bank for the core matched to it
    always_comb begin
      case_read[h] = '0;
      case_addr[h] = '0;
      for (int k = 0; k < WindowBanks; k++) begin
        for (int c = 0; c < NumCores; c++) begin
          case_read[h][k] |= case_grant[h][c][k];
          case_addr[h][k] |= {CoreWidth'(c), rptr_q[c][k]} & {RamAddrWidth{case_grant[h][c][k]}};
        end
      end
    end
  end

  // Select the match of the held core
  assign select = {!(|hold_i), hold_i};

  always_comb begin
    grant = '0;
    read = '0;
    read_addr = '0;
    for (int h = 0; h <= NumCores; h++) begin
      grant |= case_grant[h] & {(NumCores * WindowBanks) {select[h]}};
      read |= case_read[h] & {WindowBanks{select[h]}};
      read_addr |= case_addr[h] & {(WindowBanks * RamAddrWidth) {select[h]}};
    end
  end

  assign pop = grant & {(NumCores * WindowBanks) {!flush_i}};

  // Rotate the banks over the cores every cycle, and move each core's turn past the bank it
  // read and each bank's turn past the core it served
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      diagonal_q <= '0;
      turn_q <= '0;
      bank_turn_q <= '0;
    end else begin
      diagonal_q <= diagonal_q + 1'b1;
      for (int c = 0; c < NumCores; c++) begin
        for (int k = 0; k < WindowBanks; k++) begin
          if (pop[c][k]) begin
            turn_q[c] <= BankWidth'(k) + 1'b1;
            bank_turn_q[k] <= CoreWidth'(c) + 1'b1;
          end
        end
      end
    end
  end

  // Keep pointers and occupancy per core and bank. Credits at the request port keep a queue
  // from filling, so a write never meets a read of the same word.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      count_q  <= '0;
      filled_q <= '0;
      wptr_q   <= '0;
      rptr_q   <= '0;
    end else begin
      wptr_q <= wptr_next;
      for (int c = 0; c < NumCores; c++) begin
        for (int k = 0; k < WindowBanks; k++) begin
          if (pop[c][k]) begin
            rptr_q[c][k] <= (rptr_q[c][k] == LastPtr) ? '0 : rptr_q[c][k] + 1'b1;
          end
          count_q[c][k] <= pop[c][k] ? count_q[c][k] + CountWidth'(push_q[c][k]) - 1'b1
              : count_q[c][k] + CountWidth'(push_q[c][k]);
          filled_q[c][k] <= push_q[c][k] || count_q[c][k] > CountWidth'(1)
              || (count_q[c][k] == CountWidth'(1) && !pop[c][k]);
        end
      end
    end
  end

  // Hold each bank's beats of all cores in one RAM, a fixed region per core
  for (genvar k = 0; k < WindowBanks; k++) begin : g_bank
    gna_ram_1r1w #(
        .Depth   (NumCores * Depth),
        .Width   ($bits(staged_t)),
        .HoldRead(1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (bank_push_q[k]),
        .waddr_i(write_addr_q[k]),
        .wdata_i(push_beat_i[k]),
        .re_i   (read[k] && !flush_i),
        .raddr_i(read_addr[k]),
        .rdata_o(read_data[k])
    );
  end

  // Route each bank's read data to its core in the next cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      pop_q <= '0;
    end else begin
      pop_q <= pop;
    end
  end

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      valid_o[c] = pop_q[c] != '0;
      beat_o[c]  = '0;
      for (int k = 0; k < WindowBanks; k++) begin
        beat_o[c] |= read_data[k] & {$bits(staged_t) {pop_q[c][k]}};
      end
    end
  end

  assign popped_o = pop_q;
  assign empty_o  = count_q == '0 && push_q == '0 && pop_q == '0;

endmodule
