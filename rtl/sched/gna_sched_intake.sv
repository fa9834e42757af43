// Record intake and per-segment beat counts

module gna_sched_intake
  import gna_pkg::*;
#(
    parameter int unsigned RecSlots = 4,
    parameter int unsigned EdgeIndexWidth = 5,
    parameter int unsigned ChunkBeatsWidth = 6,
    parameter int unsigned StoreWidth = VertexWidth + 8 + BitmapWidth,
    localparam int unsigned RecSlotWidth = $clog2(RecSlots),
    localparam int unsigned OrderCountWidth = $clog2(RecSlots + 1),
    localparam int unsigned StoreAddrWidth = RecSlotWidth + EdgeIndexWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    // Pass settings
    input logic self_en_i,
    input logic mean_i,
    input logic [7:0] self_factor_i,
    input logic skip_en_i,
    input logic concentrated_only_i,
    input logic [DegreeWidth-1:0] threshold_i,
    input bitmap_t row_mask_i,
    // Vertex records
    input logic rec_valid_i,
    output logic rec_ready_o,
    input logic rec_head_i,
    input vertex_t rec_vertex_i,
    input logic [DegreeWidth-1:0] rec_degree_i,
    input logic signed [7:0] rec_weight_i,
    input bitmap_t rec_bitmap_i,
    input logic rec_last_i,
    // Edge store write port
    output logic store_we_o,
    output logic [StoreAddrWidth-1:0] store_waddr_o,
    output logic [StoreWidth-1:0] store_wdata_o,
    // Record slots
    output logic ready_valid_o,
    output logic [RecSlotWidth-1:0] ready_slot_o,
    output vertex_t [RecSlots-1:0] slot_vertex_o,
    output logic [RecSlots-1:0][DegreeWidth-1:0] slot_degree_o,
    output bitmap_t [RecSlots-1:0] slot_self_bitmap_o,
    output coef_t [RecSlots-1:0] slot_self_coef_o,
    output logic [RecSlots-1:0] slot_disperse_o,
    output logic [RecSlots-1:0][2:0] slot_chunks_o,
    output logic [RecSlots-1:0][MaxChunks-1:0][MaxSegments-1:0][ChunkBeatsWidth-1:0] slot_beats_o,
    output logic [RecSlots-1:0][MaxChunks-1:0][MaxSegments-1:0][BlocksPerSegment-1:0] slot_zero_o,
    output logic intake_busy_o,
    // Slot hand-back
    input logic opened_i,
    input logic release_i,
    input logic [RecSlotWidth-1:0] release_slot_i
);

  localparam int unsigned ChunkIndexWidth = $clog2(MaxChunks);

  // Acceptance state
  logic expect_head_q;
  logic [RecSlotWidth-1:0] write_slot_q;
  logic [EdgeIndexWidth-1:0] write_index_q;
  logic [RecSlots-1:0] busy_q;
  logic free_any;
  logic [RecSlotWidth-1:0] free_slot;
  logic accept;
  logic order_empty;
  // The queue has one entry per record slot and cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic order_full;
  logic [OrderCountWidth-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Registered beat
  logic in_valid_q;
  logic in_head_q;
  logic in_last_q;
  logic [RecSlotWidth-1:0] in_slot_q;
  logic [EdgeIndexWidth-1:0] in_index_q;
  vertex_t in_vertex_q;
  logic [DegreeWidth-1:0] in_degree_q;
  logic signed [7:0] in_weight_q;
  bitmap_t in_bitmap_q;

  // Per-slot record fields
  vertex_t [RecSlots-1:0] vertex_q;
  logic [RecSlots-1:0][DegreeWidth-1:0] degree_q;
  bitmap_t [RecSlots-1:0] self_bitmap_q;
  coef_t [RecSlots-1:0] self_coef_q;
  logic [RecSlots-1:0] disperse_q;
  logic [RecSlots-1:0][2:0] chunks_q;
  logic [RecSlots-1:0][MaxChunks-1:0][MaxSegments-1:0][ChunkBeatsWidth-1:0] beats_q;
  logic [RecSlots-1:0][MaxChunks-1:0][MaxSegments-1:0][BlocksPerSegment-1:0] zero_q;

  // Beat terms per segment
  bitmap_t bitmap;
  logic [MaxSegments-1:0][2:0] term_beats;
  logic [MaxSegments-1:0][BlocksPerSegment-1:0] term_zero;
  logic [ChunkIndexWidth-1:0] in_chunk;
  logic [DegreeWidth-1:0] mean_count;
  logic [12:0] self_coef;

  // Accept a header only when a slot is free
  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int i = RecSlots - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        free_any  = 1'b1;
        free_slot = RecSlotWidth'(i);
      end
    end
  end

  // Ready drops at once on stop; the state is cleared on the next edge
  assign rec_ready_o = !flush_i && (!expect_head_q || free_any);
  assign accept = rec_valid_i && (!expect_head_q || free_any);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      expect_head_q <= 1'b1;
      write_slot_q  <= '0;
      write_index_q <= '0;
    end else if (accept) begin
      if (rec_head_i) begin
        write_index_q <= '0;
        write_slot_q  <= free_slot;
      end else begin
        write_index_q <= write_index_q + 1'b1;
      end
      expect_head_q <= rec_last_i;
    end
  end

  // Register the beat
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_head_q   <= rec_head_i;
      in_last_q   <= rec_last_i;
      in_slot_q   <= rec_head_i ? free_slot : write_slot_q;
      in_index_q  <= write_index_q;
      in_vertex_q <= rec_vertex_i;
      in_degree_q <= rec_degree_i;
      in_weight_q <= rec_weight_i;
      in_bitmap_q <= rec_bitmap_i;
    end
  end

  // Force every block present when skipping is off
  assign bitmap   = in_bitmap_q | {BitmapWidth{!skip_en_i}};

  // Deal edge i to chunk i mod 4, the order in which request issue replays a split segment
  assign in_chunk = in_index_q[ChunkIndexWidth-1:0];

  // Count the blocks of every segment in one step
  always_comb begin
    for (int s = 0; s < MaxSegments; s++) begin
      logic [BlocksPerSegment-1:0] present;
      present = bitmap[BlocksPerSegment*s+:BlocksPerSegment]
          & row_mask_i[BlocksPerSegment*s+:BlocksPerSegment];
      term_zero[s] = ~bitmap[BlocksPerSegment*s+:BlocksPerSegment]
          & row_mask_i[BlocksPerSegment*s+:BlocksPerSegment];
      term_beats[s] = 3'(present[0]) + 3'(present[1]) + 3'(present[2]) + 3'(present[3]);
    end
  end

  // Self coefficient
  assign mean_count = (mean_i && (in_degree_q != '0)) ? in_degree_q : DegreeWidth'(1);
  assign self_coef  = 13'(self_factor_i) * 13'(mean_count);

  // Record fields from the header
  always_ff @(posedge clk_i) begin
    if (in_valid_q && in_head_q) begin
      vertex_q[in_slot_q] <= in_vertex_q;
      degree_q[in_slot_q] <= in_degree_q;
      self_bitmap_q[in_slot_q] <= bitmap;
      self_coef_q[in_slot_q] <= coef_t'(self_coef);
      disperse_q[in_slot_q] <= !concentrated_only_i && (in_degree_q > threshold_i);
      chunks_q[in_slot_q] <= (in_degree_q >= DegreeWidth'(MaxChunks)) ? 3'(MaxChunks) : in_degree_q[2:0];
    end
  end

  // Beat and zero counts per chunk and segment
  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      for (int k = 0; k < MaxChunks; k++) begin
        for (int s = 0; s < MaxSegments; s++) begin
          if (in_head_q) begin
            if ((k == 0) && self_en_i) begin
              beats_q[in_slot_q][k][s] <= ChunkBeatsWidth'(term_beats[s]);
              zero_q[in_slot_q][k][s]  <= term_zero[s];
            end else begin
              beats_q[in_slot_q][k][s] <= '0;
              zero_q[in_slot_q][k][s]  <= '0;
            end
          end else if (in_chunk == ChunkIndexWidth'(k)) begin
            beats_q[in_slot_q][k][s] <= beats_q[in_slot_q][k][s] + ChunkBeatsWidth'(term_beats[s]);
            zero_q[in_slot_q][k][s]  <= zero_q[in_slot_q][k][s] | term_zero[s];
          end
        end
      end
    end
  end

  // Track slot ownership
  // A record without edges frees its slot once its units are opened, because no request reads it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      busy_q <= '0;
    end else begin
      for (int i = 0; i < RecSlots; i++) begin
        if (accept && rec_head_i && (free_slot == RecSlotWidth'(i))) begin
          busy_q[i] <= 1'b1;
        end else if (release_i && (release_slot_i == RecSlotWidth'(i))) begin
          busy_q[i] <= 1'b0;
        end else if (opened_i && (ready_slot_o == RecSlotWidth'(i)) && (degree_q[i] == '0)) begin
          busy_q[i] <= 1'b0;
        end
      end
    end
  end

  // Complete records in arrival order
  gna_fifo #(
      .Width(RecSlotWidth),
      .Depth(RecSlots)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (in_valid_q && in_last_q),
      .wdata_i(in_slot_q),
      .full_o (order_full),
      .pop_i  (opened_i),
      .rdata_o(ready_slot_o),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  assign ready_valid_o = !order_empty;

  // Edge store
  assign store_we_o = in_valid_q && !in_head_q;
  assign store_waddr_o = {in_slot_q, in_index_q};
  assign store_wdata_o = {in_vertex_q, in_weight_q, bitmap};

  assign slot_vertex_o = vertex_q;
  assign slot_degree_o = degree_q;
  assign slot_self_bitmap_o = self_bitmap_q;
  assign slot_self_coef_o = self_coef_q;
  assign slot_disperse_o = disperse_q;
  assign slot_chunks_o = chunks_q;
  assign slot_beats_o = beats_q;
  assign slot_zero_o = zero_q;
  assign intake_busy_o = in_valid_q || !expect_head_q || (busy_q != '0);

endmodule
