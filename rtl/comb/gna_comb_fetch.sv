// ABC block prefetch for the array rows

module gna_comb_fetch
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    localparam int unsigned RowWidth = $clog2(Dim),
    localparam int unsigned CountWidth = $clog2(Dim + 1),
    localparam int unsigned ColBlockWidth = $clog2(MaxOutputs / Dim + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            enable_i,
    input  logic      [BlockCountWidth-1:0] blocks_i,
    input  logic      [  ColBlockWidth-1:0] col_blocks_i,
    // Tiles from the ABC
    input  logic                            tile_valid_i,
    output logic                            tile_ready_o,
    input  logic      [      TileWidth-1:0] tile_vertices_i,
    // Tile handed on to the vertex scheduler
    input  logic                            sched_room_i,
    output logic                            sched_push_o,
    // ABC reads
    output logic                            rd_valid_o,
    output abc_addr_t                       rd_addr_o,
    output logic                            release_o,
    // Row prefetch registers
    input  logic      [            Dim-1:0] busy_i,
    output logic                            reserve_o,
    output logic      [       RowWidth-1:0] reserve_row_o,
    output logic                            fill_o,
    output logic      [       RowWidth-1:0] fill_row_o,
    output logic                            held_o,
    output logic                            idle_o
);

  logic                                          enable_q;
  logic                                          held_q;
  logic      [  ColBlockWidth-1:0]               col_block_q;
  logic      [     AbcAddrWidth:0]               group_addr_q;
  logic      [BlockCountWidth-1:0]               block_q;
  logic      [       RowWidth-1:0]               row_q;
  logic      [     CountWidth-1:0]               count_q;
  logic      [      TileWidth-1:0]               remain_q;
  logic      [      TileWidth-1:0]               tile_vertices_q;
  abc_addr_t                                     addr_q;
  logic      [                1:0]               read_q;
  logic      [                1:0]               last_q;
  logic      [                1:0][RowWidth-1:0] read_row_q;

  logic                                          issue;
  logic                                          row_end;
  logic                                          block_end;
  logic                                          group_end;
  logic                                          tile_end;
  logic      [     AbcAddrWidth:0]               group_step;
  logic      [     AbcAddrWidth:0]               next_group_addr;
  logic      [     CountWidth-1:0]               first_count;
  logic      [     CountWidth-1:0]               next_count;

  // Register the pass mode, which holds for the whole pass
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  assign tile_ready_o = enable_q && !held_q && (read_q == '0) && sched_room_i;
  assign sched_push_o = tile_valid_i && tile_ready_o;

  assign issue = held_q && !busy_i[row_q];
  assign row_end = (CountWidth'(row_q) + 1'b1) == count_q;
  assign block_end = row_end && ((block_q + 1'b1) == blocks_i);
  assign group_end = block_end && (remain_q == '0);
  assign tile_end = group_end && ((col_block_q + 1'b1) == col_blocks_i);

  assign group_step = (AbcAddrWidth + 1)'(blocks_i) << RowWidth;
  assign next_group_addr = group_addr_q + group_step;
  assign first_count = (tile_vertices_q >= TileWidth'(Dim)) ? CountWidth'(Dim)
                                                            : CountWidth'(tile_vertices_q);
  assign next_count = (remain_q >= TileWidth'(Dim)) ? CountWidth'(Dim) : CountWidth'(remain_q);

  // Walk column blocks, vertex groups, blocks and rows of the held tile
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      held_q          <= 1'b0;
      col_block_q     <= '0;
      group_addr_q    <= '0;
      block_q         <= '0;
      row_q           <= '0;
      count_q         <= '0;
      remain_q        <= '0;
      tile_vertices_q <= '0;
      addr_q          <= '0;
    end else if (sched_push_o) begin
      held_q <= 1'b1;
      col_block_q <= '0;
      group_addr_q <= '0;
      block_q <= '0;
      row_q <= '0;
      addr_q <= '0;
      tile_vertices_q <= tile_vertices_i;
      count_q         <= (tile_vertices_i >= TileWidth'(Dim)) ? CountWidth'(Dim)
                                                              : CountWidth'(tile_vertices_i);
      remain_q <= (tile_vertices_i >= TileWidth'(Dim)) ? tile_vertices_i - TileWidth'(Dim) : '0;
    end else if (issue) begin
      if (tile_end) begin
        held_q <= 1'b0;
      end else if (group_end) begin
        col_block_q  <= col_block_q + 1'b1;
        group_addr_q <= '0;
        block_q      <= '0;
        row_q        <= '0;
        addr_q       <= '0;
        count_q      <= first_count;
        remain_q     <= tile_vertices_q - TileWidth'(first_count);
      end else if (block_end) begin
        group_addr_q <= next_group_addr;
        block_q      <= '0;
        row_q        <= '0;
        addr_q       <= AbcAddrWidth'(next_group_addr);
        count_q      <= next_count;
        remain_q     <= remain_q - TileWidth'(next_count);
      end else if (row_end) begin
        block_q <= block_q + 1'b1;
        row_q   <= '0;
        addr_q  <= AbcAddrWidth'(group_addr_q) + AbcAddrWidth'(block_q) + 1'b1;
      end else begin
        row_q  <= row_q + 1'b1;
        addr_q <= addr_q + AbcAddrWidth'(blocks_i);
      end
    end
  end

  // Wait two cycles for the read data
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      read_q     <= '0;
      last_q     <= '0;
      read_row_q <= '0;
    end else begin
      read_q     <= {read_q[0], issue};
      last_q     <= {last_q[0], issue && tile_end};
      read_row_q <= {read_row_q[0], row_q};
    end
  end

  assign rd_valid_o    = issue;
  assign rd_addr_o     = addr_q;
  assign reserve_o     = issue;
  assign reserve_row_o = row_q;
  assign fill_o        = read_q[1];
  assign fill_row_o    = read_row_q[1];
  assign release_o     = last_q[1];
  assign held_o        = held_q;
  assign idle_o        = !held_q && (read_q == '0);

endmodule
