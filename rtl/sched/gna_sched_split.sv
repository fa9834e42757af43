// Split slot table

module gna_sched_split #(
    parameter int unsigned Slots = 8,
    parameter int unsigned ChunkWidth = 3,
    localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    // Allocation by the dispatcher
    output logic                                  free_o,
    output logic [ SlotWidth-1:0]                 free_slot_o,
    input  logic                                  alloc_i,
    input  logic [ChunkWidth-1:0]                 alloc_planned_i,
    // Chunk retirement from the merge unit
    input  logic                                  retire_valid_i,
    input  logic [ SlotWidth-1:0]                 retire_slot_i,
    // Segment finalization
    output logic                                  final_valid_o,
    output logic [ SlotWidth-1:0]                 final_slot_o,
    input  logic                                  final_ready_i,
    // State for idle and checks
    output logic [     Slots-1:0]                 allocated_o,
    output logic [     Slots-1:0][ChunkWidth-1:0] planned_o,
    output logic [     Slots-1:0][ChunkWidth-1:0] retired_o
);

  logic [Slots-1:0] allocated_q;
  logic [Slots-1:0][ChunkWidth-1:0] planned_q;
  logic [Slots-1:0][ChunkWidth-1:0] retired_q;
  logic [Slots-1:0] complete;
  logic final_valid_q;
  logic [SlotWidth-1:0] final_slot_q;
  logic final_fire;
  logic complete_any;
  logic [SlotWidth-1:0] complete_slot;

  // Find a free slot and a complete slot
  always_comb begin
    free_o = 1'b0;
    free_slot_o = '0;
    complete_any = 1'b0;
    complete_slot = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      complete[i] = allocated_q[i] && (retired_q[i] == planned_q[i]);
      if (!allocated_q[i]) begin
        free_o = 1'b1;
        free_slot_o = SlotWidth'(i);
      end
      if (complete[i]) begin
        complete_any  = 1'b1;
        complete_slot = SlotWidth'(i);
      end
    end
  end

  assign final_fire = final_valid_o && final_ready_i;

  // Slot state
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      allocated_q <= '0;
      planned_q   <= '0;
      retired_q   <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        if (alloc_i && (free_slot_o == SlotWidth'(i))) begin
          allocated_q[i] <= 1'b1;
          planned_q[i]   <= alloc_planned_i;
          retired_q[i]   <= '0;
        end else begin
          if (retire_valid_i && (retire_slot_i == SlotWidth'(i))) begin
            retired_q[i] <= retired_q[i] + 1'b1;
          end
          if (final_fire && (final_slot_q == SlotWidth'(i))) begin
            allocated_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Hold the chosen slot stable until the merge unit takes it
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      final_valid_q <= 1'b0;
      final_slot_q  <= '0;
    end else if (final_fire) begin
      final_valid_q <= 1'b0;
    end else if (!final_valid_q && complete_any) begin
      final_valid_q <= 1'b1;
      final_slot_q  <= complete_slot;
    end
  end

  assign final_valid_o = final_valid_q && !flush_i;
  assign final_slot_o = final_slot_q;
  assign allocated_o = allocated_q;
  assign planned_o = planned_q;
  assign retired_o = retired_q;

endmodule
