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

    // Up to one hit beat per bank, all for one core
    input logic    [WindowBanks-1:0] push_i,
    input logic    [  CoreWidth-1:0] push_core_i,
    input staged_t [WindowBanks-1:0] push_beat_i,

    // Read one beat per core unless a miss beat takes the core in the next cycle
    input  logic [NumCores-1:0]                  hold_i,
    output logic [NumCores-1:0][WindowBanks-1:0] pop_o,

    // Beats read in the cycle before
    output logic    [NumCores-1:0] valid_o,
    output staged_t [NumCores-1:0] beat_o,
    output logic                   empty_o
);

  localparam int unsigned RamAddrWidth = CoreWidth + PtrWidth;
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  logic [NumCores-1:0][WindowBanks-1:0][CountWidth-1:0] count_q;
  logic [NumCores-1:0][WindowBanks-1:0][PtrWidth-1:0] wptr_q;
  logic [NumCores-1:0][WindowBanks-1:0][PtrWidth-1:0] rptr_q;
  logic [NumCores-1:0][WindowBanks-1:0] ready;
  logic [NumCores-1:0][WindowBanks-1:0] grant;
  logic [NumCores-1:0][WindowBanks-1:0] grant_q;
  logic [NumCores-1:0][BankWidth-1:0] turn_q;
  logic [NumCores-1:0][BankWidth-1:0] pick;
  logic [CoreWidth-1:0] first_q;
  logic [WindowBanks-1:0] read;
  logic [WindowBanks-1:0][CoreWidth-1:0] read_core;
  staged_t [WindowBanks-1:0] read_data;

  // Offer the nonempty queues of each core that is free in the next cycle
  for (genvar c = 0; c < NumCores; c++) begin : g_ready
    for (genvar k = 0; k < WindowBanks; k++) begin : g_bank
      assign ready[c][k] = count_q[c][k] != '0 && !hold_i[c] && !flush_i;
    end
  end

  // Match cores to banks, one read per bank and core. The cores choose in turn from a first
  // core that moves every cycle, and each takes the next free bank after its last one.
  always_comb begin
    logic [WindowBanks-1:0] taken;
    taken = '0;
    grant = '0;
    pick  = turn_q;
    for (int i = 0; i < NumCores; i++) begin
      logic [CoreWidth-1:0] core;
      logic [WindowBanks-1:0] offer;
      logic found;
      core  = first_q + CoreWidth'(i);
      offer = ready[core] & ~taken;
      found = 1'b0;
      for (int j = WindowBanks - 1; j >= 0; j--) begin
        logic [BankWidth-1:0] candidate;
        candidate = turn_q[core] + BankWidth'(j);
        if (offer[candidate]) begin
          pick[core] = candidate;
          found = 1'b1;
        end
      end
      if (found) begin
        grant[core][pick[core]] = 1'b1;
        taken[pick[core]] = 1'b1;
      end
    end
  end

  // Move the first core every cycle and each core's turn past the bank it read
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      first_q <= '0;
      turn_q  <= '0;
    end else begin
      first_q <= first_q + 1'b1;
      for (int c = 0; c < NumCores; c++) begin
        if (grant[c] != '0) begin
          turn_q[c] <= pick[c] + 1'b1;
        end
      end
    end
  end

  // Keep pointers and occupancy per core and bank. Credits at the request port keep a queue
  // from filling, so a write never meets a read of the same word.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      count_q <= '0;
      wptr_q  <= '0;
      rptr_q  <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        for (int k = 0; k < WindowBanks; k++) begin
          logic write;
          write = push_i[k] && push_core_i == CoreWidth'(c);
          if (write) begin
            wptr_q[c][k] <= (wptr_q[c][k] == LastPtr) ? '0 : wptr_q[c][k] + 1'b1;
          end
          if (grant[c][k]) begin
            rptr_q[c][k] <= (rptr_q[c][k] == LastPtr) ? '0 : rptr_q[c][k] + 1'b1;
          end
          count_q[c][k] <= count_q[c][k] + CountWidth'(write) - CountWidth'(grant[c][k]);
        end
      end
    end
  end

  // Find the core that reads each bank
  always_comb begin
    read_core = '0;
    for (int k = 0; k < WindowBanks; k++) begin
      read[k] = 1'b0;
      for (int c = 0; c < NumCores; c++) begin
        if (grant[c][k]) begin
          read[k] = 1'b1;
          read_core[k] = CoreWidth'(c);
        end
      end
    end
  end

  // Hold each bank's beats of all cores in one RAM, a fixed region per core
  for (genvar k = 0; k < WindowBanks; k++) begin : g_bank
    logic [RamAddrWidth-1:0] write_addr;
    logic [RamAddrWidth-1:0] read_addr;

    assign write_addr = {push_core_i, wptr_q[push_core_i][k]};
    assign read_addr  = {read_core[k], rptr_q[read_core[k]][k]};

    gna_ram_1r1w #(
        .Depth   (NumCores * Depth),
        .Width   ($bits(staged_t)),
        .HoldRead(1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (push_i[k]),
        .waddr_i(write_addr),
        .wdata_i(push_beat_i[k]),
        .re_i   (read[k]),
        .raddr_i(read_addr),
        .rdata_o(read_data[k])
    );
  end

  // Route each bank's read data to its core in the next cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant;
    end
  end

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      valid_o[c] = grant_q[c] != '0;
      beat_o[c]  = '0;
      for (int k = 0; k < WindowBanks; k++) begin
        beat_o[c] |= read_data[k] & {$bits(staged_t) {grant_q[c][k]}};
      end
    end
  end

  assign pop_o   = grant;
  assign empty_o = count_q == '0 && grant_q == '0;

endmodule
