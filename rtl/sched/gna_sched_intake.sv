// Record intake and per-segment beat counts

module gna_sched_intake
  import gna_pkg::*;
  import gna_sched_pkg::chunk_count_t;
  import gna_sched_pkg::rec_head_t;
  import gna_sched_pkg::rec_word_t;
#(
    parameter int unsigned RecSlots = 4,
    parameter int unsigned EdgeIndexWidth = 5,
    parameter int unsigned StoreWidth = VertexWidth + 8 + BitmapWidth,
    localparam int unsigned RecSlotWidth = $clog2(RecSlots),
    localparam int unsigned OrderCountWidth = $clog2(RecSlots + 1),
    localparam int unsigned StoreAddrWidth = RecSlotWidth + EdgeIndexWidth,
    localparam int unsigned ChunkIndexWidth = $clog2(MaxChunks),
    localparam int unsigned RecAddrWidth = RecSlotWidth + ChunkIndexWidth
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
    // Record store write port, shared by both copies
    output logic rec_we_o,
    output logic [RecAddrWidth-1:0] rec_waddr_o,
    output rec_word_t rec_wdata_o,
    // Count copy read port
    output logic count_re_o,
    output logic [RecAddrWidth-1:0] count_raddr_o,
    input chunk_count_t count_rdata_i,
    // Counts that a beat adds to, read only by the bound checker
    output logic count_base_valid_o,
    output logic count_base_forwarded_o,
    output chunk_count_t count_base_o,
    // Record slots
    output logic ready_valid_o,
    output logic [RecSlotWidth-1:0] ready_slot_o,
    output logic [RecSlots-1:0] slot_single_o,
    output logic intake_busy_o,
    // Slot hand-back
    input logic opened_i,
    input logic release_i,
    input logic [RecSlotWidth-1:0] release_slot_i
);

  // Acceptance state
  logic expect_head_q;
  logic [RecSlotWidth-1:0] write_slot_q;
  logic [EdgeIndexWidth-1:0] write_index_q;
  logic fill_disperse_q;
  logic [ChunkIndexWidth-1:0] accept_chunk;
  logic accept_first;
  logic [RecSlotWidth-1:0] accept_slot;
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
  logic [ChunkIndexWidth-1:0] in_chunk_q;
  logic in_first_q;
  vertex_t in_vertex_q;
  logic [DegreeWidth-1:0] in_degree_q;
  logic signed [7:0] in_weight_q;
  bitmap_t in_bitmap_q;

  // Control bits of each slot that are needed before the dispatcher reads the store
  logic [RecSlots-1:0] single_q;
  logic [RecSlots-1:0] empty_q;

  // Header of the record being filled
  rec_head_t fill_head_q;
  rec_head_t head;

  // Beat terms per segment
  bitmap_t bitmap;
  logic [MaxSegments-1:0][2:0] term_beats;
  logic [MaxSegments-1:0][BlocksPerSegment-1:0] term_zero;
  logic [DegreeWidth-1:0] mean_count;
  logic [12:0] self_coef;

  // Count update and forwarding
  logic count_hit;
  logic forward_q;
  chunk_count_t forward_counts_q;
  chunk_count_t base;
  chunk_count_t counts;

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
      write_slot_q <= '0;
      write_index_q <= '0;
      fill_disperse_q <= 1'b0;
    end else if (accept) begin
      if (rec_head_i) begin
        write_index_q <= '0;
        write_slot_q <= free_slot;
        fill_disperse_q <= !concentrated_only_i && (rec_degree_i > threshold_i);
      end else begin
        write_index_q <= write_index_q + 1'b1;
      end
      expect_head_q <= rec_last_i;
    end
  end

  // Deal edge i of a split record to chunk i mod 4, the order in which request issue replays
  // it. A whole record adds every edge into chunk 0, so the dispatcher reads its sums in one word.
  assign accept_slot = rec_head_i ? free_slot : write_slot_q;
  assign accept_chunk = (rec_head_i || !fill_disperse_q) ? '0 : write_index_q[ChunkIndexWidth-1:0];

  // The first edge of chunks 1 to 3 starts from zero
  assign accept_first = !rec_head_i && (accept_chunk != '0) && (write_index_q < EdgeIndexWidth'(MaxChunks));

  // Read the chunk that the edge adds to, except where its counts start from zero, to save the
  // read power of the count copy
  assign count_re_o = accept && !rec_head_i && !accept_first;
  assign count_raddr_o = {accept_slot, accept_chunk};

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
      in_slot_q   <= accept_slot;
      in_index_q  <= write_index_q;
      in_chunk_q  <= accept_chunk;
      in_first_q  <= accept_first;
      in_vertex_q <= rec_vertex_i;
      in_degree_q <= rec_degree_i;
      in_weight_q <= rec_weight_i;
      in_bitmap_q <= rec_bitmap_i;
    end
  end

  // Force every block present when skipping is off
  assign bitmap = in_bitmap_q | {BitmapWidth{!skip_en_i}};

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

  // Header of a new record
  always_comb begin
    head.vertex = in_vertex_q;
    head.degree = in_degree_q;
    head.self_bitmap = bitmap;
    head.self_coef = coef_t'(self_coef);
    head.disperse = fill_disperse_q;
    head.chunks = (in_degree_q >= DegreeWidth'(MaxChunks)) ? 3'(MaxChunks) : in_degree_q[2:0];
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q && in_head_q) begin
      fill_head_q <= head;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      single_q <= '0;
      empty_q  <= '0;
    end else if (in_valid_q && in_head_q) begin
      single_q[in_slot_q] <= !head.disperse || (head.chunks == 3'd1);
      empty_q[in_slot_q]  <= (in_degree_q == '0);
    end
  end

  // Take the counts of the previous write to the same word from the forwarding register, since
  // the store returns no data for a word read while it is written
  assign count_hit = rec_we_o && count_re_o && (rec_waddr_o == count_raddr_o);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= count_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_hit) begin
      forward_counts_q <= counts;
    end
  end

  // Start each chunk from zero at its first edge
  always_comb begin
    if (in_first_q) begin
      base = '0;
    end else if (forward_q) begin
      base = forward_counts_q;
    end else begin
      base = count_rdata_i;
    end
  end

  // Beat and zero counts of the written chunk
  always_comb begin
    for (int s = 0; s < MaxSegments; s++) begin
      if (in_head_q) begin
        counts[s].beats = self_en_i ? ExpBeatsWidth'(term_beats[s]) : '0;
        counts[s].zero  = self_en_i ? term_zero[s] : '0;
      end else begin
        counts[s].beats = base[s].beats + ExpBeatsWidth'(term_beats[s]);
        counts[s].zero  = base[s].zero | term_zero[s];
      end
    end
  end

  // Track slot ownership
  // A record without edges frees its slot once its units are opened, because no request reads it
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      busy_q <= '0;
    end else begin
      for (int i = 0; i < RecSlots; i++) begin
        if (accept && rec_head_i && (free_slot == RecSlotWidth'(i))) begin
          busy_q[i] <= 1'b1;
        end else if (release_i && (release_slot_i == RecSlotWidth'(i))) begin
          busy_q[i] <= 1'b0;
        end else if (opened_i && (ready_slot_o == RecSlotWidth'(i)) && empty_q[i]) begin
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

  // Record store
  assign rec_we_o = in_valid_q;
  assign rec_waddr_o = {in_slot_q, in_chunk_q};
  assign rec_wdata_o = '{head: in_head_q ? head : fill_head_q, counts: counts};

  assign count_base_valid_o = in_valid_q && !in_head_q && !in_first_q;
  assign count_base_forwarded_o = forward_q;
  assign count_base_o = base;

  assign slot_single_o = single_q;
  assign intake_busy_o = in_valid_q || !expect_head_q || (busy_q != '0);

endmodule
