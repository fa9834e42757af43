// Split slot table proof harness

module gna_sched_split_formal #(
    parameter int unsigned Slots = 4,
    parameter int unsigned ChunkWidth = 3,
    parameter int unsigned MaxChunks = 4,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic                  alloc_request_i,
    input logic [ChunkWidth-1:0] alloc_planned_i,
    input logic                  open_i,
    input logic [ SlotWidth-1:0] open_slot_i,
    input logic                  retire_valid_i,
    input logic [ SlotWidth-1:0] retire_slot_i,
    input logic                  final_ready_i
);

  logic free;
  logic [SlotWidth-1:0] free_slot;
  logic alloc;
  logic final_valid;
  logic [SlotWidth-1:0] final_slot;
  logic final_fire;
  logic [Slots-1:0] allocated;
  logic [Slots-1:0][ChunkWidth-1:0] planned;
  logic [Slots-1:0][ChunkWidth-1:0] retired;

  assign alloc = alloc_request_i && free;
  assign final_fire = final_valid && final_ready_i;

  gna_sched_split #(
      .Slots(Slots),
      .ChunkWidth(ChunkWidth)
  ) u_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .free_o         (free),
      .free_slot_o    (free_slot),
      .alloc_i        (alloc),
      .alloc_planned_i(alloc_planned_i),
      .retire_valid_i (retire_valid_i),
      .retire_slot_i  (retire_slot_i),
      .final_valid_o  (final_valid),
      .final_slot_o   (final_slot),
      .final_ready_i  (final_ready_i),
      .allocated_o    (allocated),
      .planned_o      (planned),
      .retired_o      (retired)
  );

  // Reference bookkeeping of every split segment
  logic started_q = 1'b0;
  logic [Slots-1:0] live_q;
  logic [Slots-1:0] used_q;
  logic [Slots-1:0] finalized_q;
  logic [Slots-1:0][ChunkWidth-1:0] ref_planned_q;
  logic [Slots-1:0][ChunkWidth-1:0] ref_opened_q;
  logic [Slots-1:0][ChunkWidth-1:0] ref_retired_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      live_q <= '0;
      used_q <= '0;
      finalized_q <= '0;
      ref_planned_q <= '0;
      ref_opened_q <= '0;
      ref_retired_q <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        if (alloc && (free_slot == SlotWidth'(i))) begin
          live_q[i] <= 1'b1;
          used_q[i] <= 1'b1;
          finalized_q[i] <= 1'b0;
          ref_planned_q[i] <= alloc_planned_i;
          ref_opened_q[i] <= '0;
          ref_retired_q[i] <= '0;
        end else begin
          if (open_i && (open_slot_i == SlotWidth'(i))) begin
            ref_opened_q[i] <= ref_opened_q[i] + 1'b1;
          end
          if (retire_valid_i && (retire_slot_i == SlotWidth'(i))) begin
            ref_retired_q[i] <= ref_retired_q[i] + 1'b1;
          end
          if (final_fire && (final_slot == SlotWidth'(i))) begin
            live_q[i] <= 1'b0;
            finalized_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // Environment: chunks open only on a live slot up to the plan, and retire once each
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume ((alloc_planned_i >= ChunkWidth'(1)) && (alloc_planned_i <= ChunkWidth'(MaxChunks)));
    if (open_i) begin
      assume (live_q[open_slot_i] && (ref_opened_q[open_slot_i] < ref_planned_q[open_slot_i]));
      assume (!(alloc && (free_slot == open_slot_i)));
    end
    if (retire_valid_i) begin
      assume (live_q[retire_slot_i] && (ref_retired_q[retire_slot_i] < ref_opened_q[retire_slot_i]));
      assume (!(alloc && (free_slot == retire_slot_i)));
    end
  end

  // Properties
  always_comb begin
    if (started_q && rst_ni && !flush_i) begin
      for (int i = 0; i < Slots; i++) begin
        // Table state follows the segments
        assert (allocated[i] == live_q[i]);
        // A retired segment keeps its complete count until the slot is reused
        if (used_q[i] && !live_q[i]) begin
          assert (finalized_q[i]);
          assert (ref_opened_q[i] == ref_planned_q[i]);
          assert (ref_retired_q[i] == ref_planned_q[i]);
        end
        if (live_q[i]) begin
          assert (used_q[i] && !finalized_q[i]);
          assert ((ref_planned_q[i] >= ChunkWidth'(1)) && (ref_planned_q[i] <= ChunkWidth'(MaxChunks)));
          assert (planned[i] == ref_planned_q[i]);
          assert (retired[i] == ref_retired_q[i]);
          assert (retired[i] <= planned[i]);
          assert (ref_retired_q[i] <= ref_opened_q[i]);
          assert (ref_opened_q[i] <= ref_planned_q[i]);
        end
      end
      // Final only for a live slot whose every planned chunk was opened and retired
      if (final_valid) begin
        assert (live_q[final_slot]);
        assert (!finalized_q[final_slot]);
        assert (retired[final_slot] == planned[final_slot]);
        assert (ref_opened_q[final_slot] == ref_planned_q[final_slot]);
        assert (ref_retired_q[final_slot] == ref_planned_q[final_slot]);
      end
      // A slot is reused only after its final handshake, with every chunk retired once
      if (alloc) begin
        assert (!live_q[free_slot]);
        if (used_q[free_slot]) begin
          assert (finalized_q[free_slot]);
          assert (ref_retired_q[free_slot] == ref_planned_q[free_slot]);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (started_q && rst_ni && !flush_i) begin
      cover (alloc && used_q[free_slot] && (ref_planned_q[free_slot] == ChunkWidth'(MaxChunks)));
      cover (final_fire && (allocated == '1));
    end
  end

endmodule
