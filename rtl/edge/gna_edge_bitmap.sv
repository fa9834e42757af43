// Bitmap cache

module gna_edge_bitmap
  import gna_pkg::*;
#(
    parameter  int unsigned Lines         = 128,
    parameter  int unsigned FillSlots     = 32,
    localparam int unsigned FillWidth     = $clog2(FillSlots),
    localparam int unsigned WordAddrWidth = AddrWidth - 3
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            halt_i,
    input  logic                            skip_en_i,
    // Resolved items
    input  logic                            lookup_valid_i,
    input  logic                            lookup_head_i,
    input  logic                            lookup_last_i,
    input  logic        [  DegreeWidth-1:0] lookup_count_i,
    input  vertex_t                         lookup_vertex_i,
    input  logic signed [              7:0] lookup_weight_i,
    input  logic                            lookup_error_i,
    input  addr_t                           lookup_error_addr_i,
    input  logic        [WordAddrWidth-1:0] lookup_word_addr_i,
    output logic                            move_o,
    // Column index out of range
    output logic                            err_valid_o,
    output addr_t                           err_addr_o,
    // Line fill requests
    output logic                            req_valid_o,
    input  logic                            req_ready_i,
    output addr_t                           req_addr_o,
    output logic        [    FillWidth-1:0] req_slot_o,
    // Line fill responses
    input  logic                            rsp_valid_i,
    input  logic        [    FillWidth-1:0] rsp_slot_i,
    input  beat_t                           rsp_data_i,
    output logic                            rsp_expected_o,
    // Entries to the record buffer
    output logic                            entry_valid_o,
    output logic                            entry_head_o,
    output logic                            entry_last_o,
    output logic        [  DegreeWidth-1:0] entry_count_o,
    output vertex_t                         entry_vertex_o,
    output logic signed [              7:0] entry_weight_o,
    output bitmap_t                         entry_bitmap_o,
    output logic                            entry_fill_o,
    output logic        [    FillWidth-1:0] entry_fill_slot_o,
    output logic        [              2:0] entry_fill_word_o,
    // Fill buffer access at retirement
    input  logic        [    FillWidth-1:0] fill_query_slot_i,
    output logic                            fill_query_returned_o,
    input  logic        [    FillWidth-1:0] fill_take_slot_i,
    output logic                            fill_take_returned_o,
    input  logic                            fill_read_i,
    input  logic        [    FillWidth-1:0] fill_read_slot_i,
    output beat_t                           fill_read_data_o,
    output logic                            busy_o
);

  localparam int unsigned SetWidth = $clog2(Lines);
  localparam int unsigned LineWidth = WordAddrWidth - 3;
  localparam int unsigned TagWidth = LineWidth - SetWidth;
  localparam int unsigned FillPtrWidth = FillWidth + 1;
  localparam int unsigned RefWidth = 10;
  localparam int unsigned RequestWidth = LineWidth + FillWidth;
  localparam int unsigned RequestDepth = 4;
  localparam int unsigned RequestCountWidth = $clog2(RequestDepth + 1);

  // Lookup stage
  logic r4_valid_q;
  logic r4_head_q;
  logic r4_last_q;
  logic [DegreeWidth-1:0] r4_count_q;
  vertex_t r4_vertex_q;
  logic signed [7:0] r4_weight_q;
  logic r4_error_q;
  addr_t r4_error_addr_q;
  logic [WordAddrWidth-1:0] r4_word_addr_q;
  logic [LineWidth-1:0] line;
  logic [SetWidth-1:0] set;
  logic [SetWidth-1:0] next_set;
  logic [TagWidth-1:0] tag;
  logic lookup;
  logic forward;
  logic line_valid;
  logic line_pending;
  logic [TagWidth-1:0] line_tag;
  logic [FillWidth-1:0] line_fill;
  logic match;
  logic hit;
  logic hit_pending;
  logic miss;
  logic stall;
  logic r4_fire;
  logic allocate;
  logic r5_reference;

  // Line state
  logic [Lines-1:0] line_valid_q;
  logic [Lines-1:0] line_pending_q;
  logic tag_read;
  logic [TagWidth-1:0] stored_tag;
  logic late_retag;
  logic late_retag_q;
  logic [TagWidth-1:0] late_tag_q;
  beat_t line_data;
  logic install_valid_q;
  logic [FillWidth-1:0] install_slot_q;
  logic [SetWidth-1:0] install_set_q;
  beat_t install_data_q;
  logic fill_line;

  // Fill slots
  logic [FillPtrWidth-1:0] fill_alloc_q;
  logic [FillPtrWidth-1:0] fill_alloc_next_q;
  logic [FillPtrWidth-1:0] fill_tail_q;
  logic [FillPtrWidth-1:0] fill_used;
  logic fill_room;
  logic [FillSlots-1:0][SetWidth-1:0] fill_set_q;
  logic [FillSlots-1:0] fill_current_q;
  logic [FillSlots-1:0] set_fills;
  logic [FillWidth-1:0] set_fill;
  logic [FillSlots-1:0] fill_returned;
  logic [FillSlots-1:0][RefWidth-1:0] fill_refs_q;
  logic fill_free;
  logic unused_full;
  logic [RequestCountWidth-1:0] fifo_count;
  logic fifo_empty;
  logic [RequestWidth-1:0] pop_data;

  // Retire stage
  logic r5_valid_q;
  logic r5_head_q;
  logic r5_last_q;
  logic [DegreeWidth-1:0] r5_count_q;
  vertex_t r5_vertex_q;
  logic signed [7:0] r5_weight_q;
  logic r5_hit_q;
  logic r5_fill_q;
  logic r5_allocate_q;
  logic [LineWidth-1:0] r5_line_q;
  logic [FillWidth-1:0] r5_alloc_slot_q;
  logic [FillWidth-1:0] r5_line_slot_q;
  logic [FillWidth-1:0] r5_fill_slot;
  logic [2:0] r5_word_q;
  logic [SetWidth-1:0] r5_set;
  logic [TagWidth-1:0] r5_tag;

  // Register the lookup
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      r4_valid_q <= 1'b0;
    end else if (move_o) begin
      r4_valid_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_o) begin
      r4_head_q       <= lookup_head_i;
      r4_last_q       <= lookup_last_i;
      r4_count_q      <= lookup_count_i;
      r4_vertex_q     <= lookup_vertex_i;
      r4_weight_q     <= lookup_weight_i;
      r4_error_q      <= lookup_error_i;
      r4_error_addr_q <= lookup_error_addr_i;
      r4_word_addr_q  <= lookup_word_addr_i;
    end
  end

  // Look up the line of eight bitmaps
  assign line = r4_word_addr_q[WordAddrWidth-1:3];
  assign set = line[SetWidth-1:0];
  assign tag = line[LineWidth-1:SetWidth];
  assign lookup = r4_valid_q && skip_en_i && !r4_error_q;

  // Read the tag of each lookup as it enters the stage. The tag store holds the word while
  // the lookup waits, so a retag of the set from the cycle of the read on is kept beside
  // it. A retag in the cycle of the read leaves the word undefined. An entry that is not
  // looked up (skipping off or a lookup error) leaves the store idle to save power.
  assign next_set = lookup_word_addr_i[3+:SetWidth];
  assign tag_read = move_o && lookup_valid_i && skip_en_i && !lookup_error_i;
  assign late_retag = r5_allocate_q && (move_o ? (r5_set == next_set) : (r5_set == set));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      late_retag_q <= 1'b0;
    end else if (late_retag) begin
      late_retag_q <= 1'b1;
    end else if (move_o) begin
      late_retag_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (late_retag) begin
      late_tag_q <= r5_tag;
    end
  end

  // Find the set's outstanding fill among the fill slots
  always_comb begin
    set_fill = '0;
    for (int unsigned i = 0; i < FillSlots; i++) begin
      set_fills[i] = fill_current_q[i] && (fill_set_q[i] == set);
      set_fill |= set_fills[i] ? FillWidth'(i) : '0;
    end
  end

  // Take a set's state from the stage behind while that stage retags it. A miss retags its
  // set a cycle late, which keeps the tag compare off the line state's write enables.
  assign forward = r5_allocate_q && (r5_set == set);
  assign line_valid = !forward && line_valid_q[set];
  assign line_pending = forward || line_pending_q[set];
  assign line_tag = forward ? r5_tag : (late_retag_q ? late_tag_q : stored_tag);
  assign line_fill = forward ? r5_alloc_slot_q : set_fill;
  assign match = (line_tag == tag);
  assign hit = line_valid && match;
  assign hit_pending = line_pending && match;
  assign miss = lookup && !hit && !hit_pending;

  // Hold every lookup while no fill could start. The tag compare is kept off this path because
  // move_o enables the whole resolve pipeline.
  assign fill_used = fill_alloc_q - fill_tail_q;
  assign fill_room = (fill_used != FillPtrWidth'(FillSlots));
  assign stall = lookup && !(fill_room && (fifo_count < RequestCountWidth'(RequestDepth - 1)));
  assign move_o = !stall && !halt_i;
  assign r4_fire = r4_valid_q && move_o;
  assign allocate = r4_fire && miss;
  assign r5_reference = r5_valid_q && r5_fill_q;

  // Pick the fill slot of the entry after the register, so the tag compare does not select it
  assign r5_fill_slot = r5_allocate_q ? r5_alloc_slot_q : r5_line_slot_q;

  assign err_valid_o = r4_fire && r4_error_q;
  assign err_addr_o = r4_error_addr_q;

  gna_fifo #(
      .Width(RequestWidth),
      .Depth(RequestDepth)
  ) u_request_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(clear_i),
      .push_i (r5_allocate_q),
      .wdata_i({r5_line_q, r5_alloc_slot_q}),
      .full_o (unused_full),
      .pop_i  (req_ready_i && !fifo_empty),
      .rdata_o(pop_data),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  assign req_valid_o = !fifo_empty;
  assign req_addr_o  = {pop_data[RequestWidth-1-:LineWidth], 6'd0};
  assign req_slot_o  = pop_data[FillWidth-1:0];

  // Install a returning line a cycle later unless the set was retagged meanwhile. The extra
  // stage keeps the slot-to-set lookup and the set state check in separate cycles.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      install_valid_q <= 1'b0;
    end else begin
      install_valid_q <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      install_slot_q <= rsp_slot_i;
      install_set_q  <= fill_set_q[rsp_slot_i];
      install_data_q <= rsp_data_i;
    end
  end

  // Drop a returning line whose set is being retagged in the same cycle, as it would have
  // been retagged already had its update not been delayed
  assign fill_line = install_valid_q && fill_current_q[install_slot_q] &&
      !(r5_allocate_q && (r5_set == install_set_q));

  // Retag a set a cycle after its miss
  assign r5_set = r5_line_q[SetWidth-1:0];
  assign r5_tag = r5_line_q[LineWidth-1:SetWidth];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      line_valid_q   <= '0;
      line_pending_q <= '0;
    end else begin
      if (fill_line) begin
        line_valid_q[install_set_q]   <= 1'b1;
        line_pending_q[install_set_q] <= 1'b0;
      end
      if (r5_allocate_q) begin
        line_valid_q[r5_set]   <= 1'b0;
        line_pending_q[r5_set] <= 1'b1;
      end
    end
  end

  gna_ram_1r1w #(
      .Depth       (Lines),
      .Width       (TagWidth),
      .SameWordRead(1'b1)
  ) u_tags (
      .clk_i  (clk_i),
      .we_i   (r5_allocate_q),
      .waddr_i(r5_set),
      .wdata_i(r5_tag),
      .re_i   (tag_read),
      .raddr_i(next_set),
      .rdata_o(stored_tag)
  );

  gna_ram_1r1w #(
      .Depth(Lines),
      .Width(BeatWidth)
  ) u_lines (
      .clk_i  (clk_i),
      .we_i   (fill_line),
      .waddr_i(install_set_q),
      .wdata_i(install_data_q),
      .re_i   (r4_fire && lookup && hit),
      .raddr_i(set),
      .rdata_o(line_data)
  );

  // Fill slots free in order once returned and no entry refers to them. An entry's reference
  // is counted a cycle after its lookup, which is early enough because the entry itself cannot
  // retire sooner and no fill comes back in that cycle.
  assign fill_free = (fill_tail_q != fill_alloc_q) &&
      fill_returned[fill_tail_q[FillWidth-1:0]] &&
      (fill_refs_q[fill_tail_q[FillWidth-1:0]] == '0);

  // Keep the next fill slot ready, so that a miss only selects it
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      fill_alloc_q      <= '0;
      fill_alloc_next_q <= FillPtrWidth'(1);
      fill_tail_q       <= '0;
      fill_refs_q       <= '0;
    end else begin
      if (allocate) begin
        fill_alloc_q      <= fill_alloc_next_q;
        fill_alloc_next_q <= fill_alloc_next_q + 1'b1;
      end
      if (fill_free) begin
        fill_tail_q <= fill_tail_q + 1'b1;
      end
      for (int unsigned i = 0; i < FillSlots; i++) begin
        if (r5_reference && (r5_fill_slot == FillWidth'(i)) &&
            !(fill_read_i && (fill_read_slot_i == FillWidth'(i)))) begin
          fill_refs_q[i] <= fill_refs_q[i] + 1'b1;
        end else if (!(r5_reference && (r5_fill_slot == FillWidth'(i))) &&
                     fill_read_i && (fill_read_slot_i == FillWidth'(i))) begin
          fill_refs_q[i] <= fill_refs_q[i] - 1'b1;
        end
      end
    end
  end

  // Record the set of a fill a cycle after its miss, long before its line can return
  always_ff @(posedge clk_i) begin
    if (r5_allocate_q) begin
      fill_set_q[r5_alloc_slot_q] <= r5_set;
    end
  end

  // Mark the fill that each pending set waits for. A retag drops the mark of the set's
  // earlier fill, and an install drops its own.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      fill_current_q <= '0;
    end else begin
      for (int unsigned i = 0; i < FillSlots; i++) begin
        if (r5_allocate_q && (fill_set_q[i] == r5_set)) begin
          fill_current_q[i] <= 1'b0;
        end
      end
      if (fill_line) begin
        fill_current_q[install_slot_q] <= 1'b0;
      end
      if (r5_allocate_q) begin
        fill_current_q[r5_alloc_slot_q] <= 1'b1;
      end
    end
  end

  // Track returned fills, emptying each slot as it is freed
  gna_edge_slots #(
      .Depth(FillSlots)
  ) u_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .head_ptr_i    (fill_tail_q),
      .tail_ptr_i    (fill_alloc_q),
      .release_i     (fill_free),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_slot_i    (rsp_slot_i),
      .rsp_expected_o(rsp_expected_o),
      .filled_o      (fill_returned)
  );

  gna_ram_1r1w #(
      .Depth(FillSlots),
      .Width(BeatWidth)
  ) u_fills (
      .clk_i  (clk_i),
      .we_i   (rsp_valid_i),
      .waddr_i(rsp_slot_i),
      .wdata_i(rsp_data_i),
      .re_i   (fill_read_i),
      .raddr_i(fill_read_slot_i),
      .rdata_o(fill_read_data_o)
  );

  assign fill_query_returned_o = fill_returned[fill_query_slot_i];
  assign fill_take_returned_o  = fill_returned[fill_take_slot_i];

  // Write the entry with its bitmap or its fill slot
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      r5_valid_q    <= 1'b0;
      r5_allocate_q <= 1'b0;
    end else begin
      r5_valid_q    <= r4_fire && !r4_error_q;
      r5_allocate_q <= allocate;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r4_fire) begin
      r5_head_q       <= r4_head_q;
      r5_last_q       <= r4_last_q;
      r5_count_q      <= r4_count_q;
      r5_vertex_q     <= r4_vertex_q;
      r5_weight_q     <= r4_weight_q;
      r5_hit_q        <= lookup && hit;
      r5_fill_q       <= lookup && !hit;
      r5_alloc_slot_q <= fill_alloc_q[FillWidth-1:0];
      r5_line_slot_q  <= line_fill;
      r5_word_q       <= r4_word_addr_q[2:0];
      r5_line_q       <= line;
    end
  end

  assign entry_valid_o = r5_valid_q;
  assign entry_head_o = r5_head_q;
  assign entry_last_o = r5_last_q;
  assign entry_count_o = r5_count_q;
  assign entry_vertex_o = r5_vertex_q;
  assign entry_weight_o = r5_weight_q;
  assign entry_bitmap_o = r5_hit_q ? line_data[64*r5_word_q+:64] : '1;
  assign entry_fill_o = r5_fill_q;
  assign entry_fill_slot_o = r5_fill_slot;
  assign entry_fill_word_o = r5_word_q;

  assign busy_o = r4_valid_q || r5_valid_q || install_valid_q || !fifo_empty;

endmodule
