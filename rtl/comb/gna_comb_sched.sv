// Vertex group scheduler and array feed

module gna_comb_sched
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    parameter int unsigned WeightIndexWidth = 11,
    localparam int unsigned PosWidth = WeightIndexWidth + 2,
    localparam int unsigned AdvanceWidth = $clog2(MaxReqBeats) + 1,
    localparam int unsigned CountWidth = $clog2(Dim + 1),
    localparam int unsigned ColBlockWidth = $clog2(MaxOutputs / Dim + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    // Pass geometry
    input  logic    [    FeatureWidth-1:0] features_i,
    input  logic    [   ColBlockWidth-1:0] col_blocks_i,
    input  logic    [  WeightIndexWidth:0] block_beats_i,
    input  addr_t                          out_addr_i,
    input  logic    [                31:0] out_stride_i,
    input  addr_t                          out_bitmap_addr_i,
    input  logic                           bitmap_en_i,
    // Tiles accepted by the prefetch
    input  logic                           tile_push_i,
    input  vertex_t                        tile_first_i,
    input  logic    [       TileWidth-1:0] tile_vertices_i,
    output logic                           tile_room_o,
    // Readiness of parameters, weights, prefetch and write-back
    input  logic                           params_ready_i,
    input  logic                           resident_i,
    input  logic    [        PosWidth-1:0] frontier_i,
    input  logic    [    AdvanceWidth-1:0] advance_i,
    output logic                           beat_release_o,
    output logic                           weight_wait_o,
    input  logic                           row0_ready_i,
    input  logic    [                 6:0] row_credit_i,
    input  logic    [                 4:0] bitmap_credit_i,
    output logic                           reserve_o,
    output logic    [      CountWidth-1:0] reserve_rows_o,
    output logic    [                 3:0] reserve_bitmaps_o,
    // Group descriptor for the write-back
    output logic                           desc_push_o,
    output addr_t                          desc_row_addr_o,
    output addr_t                          desc_bitmap_addr_o,
    output logic    [       TileWidth-1:0] desc_offset_o,
    output logic    [   ColBlockWidth-1:0] desc_col_block_o,
    output logic    [      CountWidth-1:0] desc_count_o,
    output logic                           desc_last_block_o,
    output logic                           desc_tile_last_o,
    input  logic                           desc_room_i,
    // Array feed
    output logic                           feed_valid_o,
    output logic                           feed_first_o,
    output logic                           feed_last_o,
    output logic    [                 5:0] feed_byte_o,
    output logic    [      CountWidth-1:0] feed_count_o,
    output logic                           weight_read_o,
    output logic                           weight_half_o,
    output logic    [WeightIndexWidth-1:0] weight_index_o,
    // Column block leaving the array
    output logic                           mark_o,
    output logic    [   ColBlockWidth-1:0] mark_col_block_o,
    output logic                           idle_o
);

  typedef enum logic [1:0] {
    TileIdle,
    TileBase,
    TileRun
  } tile_state_e;

  localparam int unsigned TileEntryWidth = VertexWidth + TileWidth;
  localparam int unsigned AddrLowWidth = AddrWidth / 2;
  localparam int unsigned AddrHighWidth = AddrWidth - AddrLowWidth;

  tile_state_e                 tile_state_q;

  logic                        tile_empty;
  logic                        tile_full;
  logic                        tile_pop;
  vertex_t                     head_first;
  logic        [TileWidth-1:0] head_vertices;

  // The occupancy of this FIFO is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  gna_fifo #(
      .Width(TileEntryWidth),
      .Depth(2)
  ) u_tile_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (tile_push_i),
      .wdata_i({tile_first_i, tile_vertices_i}),
      .full_o (tile_full),
      .pop_i  (tile_pop),
      .rdata_o({head_first, head_vertices}),
      .empty_o(tile_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign tile_room_o = !tile_full;

  // Tile base address
  addr_t                       mul_acc_q;
  addr_t                       mul_cand_q;
  vertex_t                     mul_plier_q;
  logic                        mul_carry_q;
  addr_t                       bitmap_base_q;
  vertex_t                     bitmap_first_q;
  logic    [   AddrLowWidth:0] bitmap_low_q;
  addr_t                       group_stride_q;
  logic    [    TileWidth-1:0] vertices_q;

  // Group walk
  logic    [ColBlockWidth-1:0] col_block_q;
  logic    [    TileWidth-1:0] offset_q;
  logic    [    TileWidth-1:0] remain_q;
  logic    [   CountWidth-1:0] count_q;
  addr_t                       col_addr_q;
  addr_t                       row_addr_q;
  logic                        row_high_q;
  logic                        row_carry_q;
  logic    [     PosWidth-1:0] weight_base_q;

  // Feed of the running group
  logic                        run_q;
  logic    [ FeatureWidth-1:0] step_q;
  logic    [   CountWidth-1:0] run_count_q;
  logic    [ColBlockWidth-1:0] run_col_block_q;
  logic                        run_release_q;
  logic    [     PosWidth-1:0] run_pos_q;
  logic    [     PosWidth-1:0] ahead_q;
  logic                        ready_q;
  logic    [ FeatureWidth-1:0] gap_q;

  // Pass geometry and write-back room, registered
  logic    [ FeatureWidth-1:0] last_feature_q;
  logic    [ColBlockWidth-1:0] last_col_block_q;
  logic                        bitmap_en_q;
  logic    [              6:0] row_credit_q;
  logic    [              4:0] bitmap_credit_q;
  logic                        desc_room_q;

  logic    [     PosWidth-1:0] start_ahead;
  logic    [     PosWidth-1:0] step_ahead;
  logic                        step;
  logic                        last_step;
  logic                        group_last;
  logic                        block_last;
  logic    [   CountWidth-1:0] first_count;
  logic    [   CountWidth-1:0] next_count;
  logic    [              3:0] bitmap_beats;
  logic    [     CountWidth:0] slot_span;
  logic                        start;
  addr_t                       bitmap_addr_q;
  addr_t                       bitmap_offset;
  addr_t                       tile_bitmap_addr;
  logic    [   AddrLowWidth:0] row_low;
  logic    [   AddrLowWidth:0] mul_low;
  addr_t                       mul_product;

  // Register the pass geometry, which holds for the whole pass, and the write-back's room.
  // The room is a cycle old, which is safe because groups start at least Dim cycles apart
  // and only a start takes room.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_feature_q   <= '0;
      last_col_block_q <= '0;
      bitmap_en_q      <= 1'b0;
      row_credit_q     <= '0;
      bitmap_credit_q  <= '0;
      desc_room_q      <= 1'b0;
    end else begin
      last_feature_q   <= features_i - 1'b1;
      last_col_block_q <= col_blocks_i - 1'b1;
      bitmap_en_q      <= bitmap_en_i;
      row_credit_q     <= row_credit_i;
      bitmap_credit_q  <= bitmap_credit_i;
      desc_room_q      <= desc_room_i;
    end
  end

  // Count the written beats ahead of the next step, for a new group and for the running one.
  // The row of the next step is ready once the count is positive, which is kept in a register
  // so that the weight buffer's read enable does not wait for the count.
  assign start_ahead = frontier_i + PosWidth'(advance_i) - weight_base_q;
  assign step_ahead = ahead_q + PosWidth'(advance_i) - PosWidth'(step && step_q[0]);
  assign step = run_q && ready_q;
  assign last_step = step && (step_q == last_feature_q);
  assign group_last = (remain_q == '0);
  assign block_last = col_block_q == last_col_block_q;

  assign first_count = (vertices_q >= TileWidth'(Dim)) ? CountWidth'(Dim) : CountWidth'(vertices_q);
  assign next_count = (remain_q >= TileWidth'(Dim)) ? CountWidth'(Dim) : CountWidth'(remain_q);

  // Count the bitmap beats of the group, one per 64-byte line touched
  assign slot_span = (CountWidth + 1)'(bitmap_addr_q[5:3]) + (CountWidth + 1)'(count_q) - 1'b1;
  assign bitmap_beats = (bitmap_en_q && block_last) ? 4'(slot_span >> 3) + 1'b1 : '0;

  assign start = (tile_state_q == TileRun) && params_ready_i && row0_ready_i
              && (gap_q == '0) && (!run_q || last_step) && desc_room_q
              && (row_credit_q >= 7'(count_q)) && (bitmap_credit_q >= 5'(bitmap_beats));

  assign tile_pop = start && group_last && block_last;

  // Multiply with the carry between the halves of the product a step behind, and add the
  // last carry on leaving the multiply
  assign mul_low = {1'b0, mul_acc_q[AddrLowWidth-1:0]} + {1'b0, mul_cand_q[AddrLowWidth-1:0]};
  assign mul_product = {
    mul_acc_q[AddrWidth-1:AddrLowWidth] + AddrHighWidth'(mul_carry_q), mul_acc_q[AddrLowWidth-1:0]
  };

  // Add the tile's bitmap offset in halves, the low half in each cycle of TileBase and the
  // high half with its carry on leaving. A tile that leaves TileBase after one cycle starts
  // at vertex 0, and the low half loaded in TileIdle is then already the sum.
  assign bitmap_offset = addr_t'({bitmap_first_q, 3'b000});
  assign tile_bitmap_addr = {
    bitmap_base_q[AddrWidth-1:AddrLowWidth] + bitmap_offset[AddrWidth-1:AddrLowWidth]
        + AddrHighWidth'(bitmap_low_q[AddrLowWidth]),
    bitmap_low_q[AddrLowWidth-1:0]
  };

  // Step the row address in halves, the high half a cycle after the low half. Groups start
  // at least Dim cycles apart, so the high half is always in place for the next group.
  assign row_low = {1'b0, row_addr_q[AddrLowWidth-1:0]} + {1'b0, group_stride_q[AddrLowWidth-1:0]};

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      tile_state_q   <= TileIdle;
      mul_acc_q      <= '0;
      mul_cand_q     <= '0;
      mul_plier_q    <= '0;
      mul_carry_q    <= 1'b0;
      bitmap_base_q  <= '0;
      bitmap_first_q <= '0;
      bitmap_low_q   <= '0;
      group_stride_q <= '0;
      bitmap_addr_q  <= '0;
      vertices_q     <= '0;
      col_block_q    <= '0;
      offset_q       <= '0;
      remain_q       <= '0;
      count_q        <= '0;
      col_addr_q     <= '0;
      row_addr_q     <= '0;
      row_high_q     <= 1'b0;
      row_carry_q    <= 1'b0;
      weight_base_q  <= '0;
    end else begin
      case (tile_state_q)
        TileIdle: begin
          if (!tile_empty) begin
            tile_state_q   <= TileBase;
            mul_acc_q      <= out_addr_i;
            mul_cand_q     <= addr_t'(out_stride_i);
            mul_plier_q    <= head_first;
            mul_carry_q    <= 1'b0;
            bitmap_base_q  <= out_bitmap_addr_i;
            bitmap_first_q <= head_first;
            bitmap_low_q   <= {1'b0, out_bitmap_addr_i[AddrLowWidth-1:0]};
            group_stride_q <= addr_t'(out_stride_i) << $clog2(Dim);
            vertices_q     <= head_vertices;
          end
        end
        // Multiply the first vertex by the stride, one bit per cycle
        TileBase: begin
          bitmap_low_q <= {1'b0, bitmap_base_q[AddrLowWidth-1:0]}
                        + {1'b0, bitmap_offset[AddrLowWidth-1:0]};
          if (mul_plier_q == '0) begin
            tile_state_q  <= TileRun;
            col_addr_q    <= mul_product;
            row_addr_q    <= mul_product;
            bitmap_base_q <= tile_bitmap_addr;
            bitmap_addr_q <= tile_bitmap_addr;
            col_block_q   <= '0;
            offset_q      <= '0;
            count_q       <= first_count;
            remain_q      <= vertices_q - TileWidth'(first_count);
            if (resident_i) begin
              weight_base_q <= '0;
            end
          end else begin
            if (mul_plier_q[0]) begin
              mul_acc_q <= {
                mul_acc_q[AddrWidth-1:AddrLowWidth] + mul_cand_q[AddrWidth-1:AddrLowWidth]
                    + AddrHighWidth'(mul_carry_q),
                mul_low[AddrLowWidth-1:0]
              };
            end else begin
              mul_acc_q[AddrWidth-1:AddrLowWidth] <= mul_acc_q[AddrWidth-1:AddrLowWidth]
                  + AddrHighWidth'(mul_carry_q);
            end
            mul_carry_q <= mul_plier_q[0] && mul_low[AddrLowWidth];
            mul_cand_q  <= mul_cand_q << 1;
            mul_plier_q <= mul_plier_q >> 1;
          end
        end
        TileRun: begin
          row_high_q <= 1'b0;
          if (row_high_q) begin
            row_addr_q[AddrWidth-1:AddrLowWidth] <= row_addr_q[AddrWidth-1:AddrLowWidth]
                + group_stride_q[AddrWidth-1:AddrLowWidth] + AddrHighWidth'(row_carry_q);
          end
          if (start) begin
            if (group_last && block_last) begin
              tile_state_q  <= TileIdle;
              weight_base_q <= weight_base_q + PosWidth'(block_beats_i);
            end else if (group_last) begin
              col_block_q   <= col_block_q + 1'b1;
              col_addr_q    <= col_addr_q + addr_t'(Dim);
              row_addr_q    <= col_addr_q + addr_t'(Dim);
              bitmap_addr_q <= bitmap_base_q;
              offset_q      <= '0;
              count_q       <= first_count;
              remain_q      <= vertices_q - TileWidth'(first_count);
              weight_base_q <= weight_base_q + PosWidth'(block_beats_i);
            end else begin
              offset_q   <= offset_q + TileWidth'(Dim);
              bitmap_addr_q <= bitmap_addr_q + addr_t'(8 * Dim);
              row_addr_q[AddrLowWidth-1:0] <= row_low[AddrLowWidth-1:0];
              row_carry_q <= row_low[AddrLowWidth];
              row_high_q <= 1'b1;
              count_q    <= next_count;
              remain_q   <= remain_q - TileWidth'(next_count);
            end
          end
        end
        default: tile_state_q <= TileIdle;
      endcase
    end
  end

  // Step through the features of the running group
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      run_q           <= 1'b0;
      step_q          <= '0;
      run_count_q     <= '0;
      run_col_block_q <= '0;
      run_release_q   <= 1'b0;
      run_pos_q       <= '0;
      ahead_q         <= '0;
      ready_q         <= 1'b0;
      gap_q           <= '0;
    end else begin
      if (start) begin
        run_q <= 1'b1;
        step_q <= '0;
        run_count_q <= count_q;
        run_col_block_q <= col_block_q;
        run_release_q <= group_last && !resident_i;
        run_pos_q <= weight_base_q;
        ahead_q <= start_ahead;
        ready_q <= !start_ahead[PosWidth-1] && (start_ahead != '0);
        gap_q <= (features_i > FeatureWidth'(Dim)) ? features_i - 1'b1 : FeatureWidth'(Dim - 1);
      end else begin
        if (last_step) begin
          run_q <= 1'b0;
        end else if (step) begin
          step_q <= step_q + 1'b1;
        end
        if (step && step_q[0]) begin
          run_pos_q <= run_pos_q + 1'b1;
        end
        ahead_q <= step_ahead;
        ready_q <= !step_ahead[PosWidth-1] && (step_ahead != '0);
        // Hold the gap while the group waits for weights, so that groups still finish
        // far enough apart for the column result buses
        if ((gap_q != '0) && !weight_wait_o) begin
          gap_q <= gap_q - 1'b1;
        end
      end
    end
  end

  assign reserve_o          = start;
  assign reserve_rows_o     = count_q;
  assign reserve_bitmaps_o  = bitmap_beats;

  assign desc_push_o        = start;
  assign desc_row_addr_o    = row_addr_q;
  assign desc_bitmap_addr_o = bitmap_addr_q;
  assign desc_offset_o      = offset_q;
  assign desc_col_block_o   = col_block_q;
  assign desc_count_o       = count_q;
  assign desc_last_block_o  = block_last;
  assign desc_tile_last_o   = group_last && block_last;

  assign feed_valid_o       = step;
  assign feed_first_o       = (step_q == '0);
  assign feed_last_o        = last_step;
  assign feed_byte_o        = step_q[5:0];
  assign feed_count_o       = run_count_q;
  assign weight_read_o      = step;
  assign weight_half_o      = step_q[0];
  assign weight_index_o     = run_pos_q[WeightIndexWidth-1:0];

  // Release each beat once the last group of the tile has read both its rows
  assign beat_release_o     = step && step_q[0] && run_release_q;
  assign weight_wait_o      = run_q && !ready_q;
  assign mark_o             = last_step;
  assign mark_col_block_o   = run_col_block_q;

  assign idle_o             = (tile_state_q == TileIdle) && tile_empty && !run_q;

endmodule
