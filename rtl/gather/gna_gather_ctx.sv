// Miss context table

module gna_gather_ctx
  import gna_pkg::*;
  import gna_gather_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      flush_i,
    input win_addr_t slot_mask_i,

    // Allocation at the decision stage
    input  logic                           alloc_i,
    input  win_addr_t                      alloc_addr_i,
    input  logic      [BeatCountWidth-1:0] alloc_beats_i,
    output ctx_t                           free_ctx_o,
    output logic      [    ContextWidth:0] busy_count_o,

    // Returning beat
    input  logic      beat_i,
    input  ctx_t      beat_ctx_i,
    output logic      beat_live_o,
    output win_addr_t beat_addr_o,

    // Retag of a slot
    input logic      retag_i,
    input win_addr_t retag_addr_i
);

  logic [NumContexts-1:0] busy_q;
  logic [NumContexts-1:0] busy_d;
  logic [NumContexts-1:0] live_q;
  logic [NumContexts-1:0] retired;
  logic [NumContexts-1:0] killed;
  logic [BeatCountWidth-1:0] beats_q[NumContexts];
  win_addr_t addr_q[NumContexts];
  logic [ContextWidth:0] busy_count_q;
  ctx_t free_ctx_q;
  ctx_t free_ctx_d;
  logic last_beat;

  // Retire a context with its last beat, and kill every context of a retagged slot. The read tag
  // has no room for a window slot and generation beside core, slot, block and coefficient, so it
  // carries a context index, and only beats of live contexts fill the window.
  assign last_beat = beat_i && beats_q[beat_ctx_i] == BeatCountWidth'(1);
  for (genvar i = 0; i < NumContexts; i++) begin : g_ctx
    assign retired[i] = last_beat && beat_ctx_i == ctx_t'(i);
    assign killed[i]  = retag_i && busy_q[i] && ((addr_q[i] ^ retag_addr_i) & slot_mask_i) == '0;
  end

  assign busy_d = (busy_q & ~retired) | ({{(NumContexts - 1) {1'b0}}, alloc_i} << free_ctx_q);

  // Choose the next free context ahead of use, from registers only. The current choice is
  // skipped whether or not it is taken, and contexts retiring now wait for the next choice, so
  // two contexts stay in reserve.
  always_comb begin
    free_ctx_d = '0;
    for (int i = NumContexts - 1; i >= 0; i--) begin
      if (!busy_q[i] && free_ctx_q != ctx_t'(i)) begin
        free_ctx_d = ctx_t'(i);
      end
    end
  end

  // Track busy and live contexts
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      busy_q       <= '0;
      live_q       <= '0;
      busy_count_q <= '0;
      free_ctx_q   <= '0;
    end else begin
      busy_q <= busy_d;
      live_q <= live_q & ~killed;
      if (alloc_i) begin
        live_q[free_ctx_q] <= 1'b1;
      end
      busy_count_q <= busy_count_q + (ContextWidth + 1)'(alloc_i) - (ContextWidth + 1)'(last_beat);
      free_ctx_q   <= free_ctx_d;
    end
  end

  // Count the beats still expected per context
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      for (int i = 0; i < NumContexts; i++) begin
        beats_q[i] <= '0;
      end
    end else begin
      if (beat_i) begin
        beats_q[beat_ctx_i] <= beats_q[beat_ctx_i] - 1'b1;
      end
      if (alloc_i) begin
        beats_q[free_ctx_q] <= alloc_beats_i;
      end
    end
  end

  // Keep the window address of each context
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      addr_q[free_ctx_q] <= alloc_addr_i;
    end
  end

  assign free_ctx_o   = free_ctx_q;
  assign busy_count_o = busy_count_q;
  assign beat_live_o  = live_q[beat_ctx_i] && !killed[beat_ctx_i];
  assign beat_addr_o  = addr_q[beat_ctx_i];

endmodule
