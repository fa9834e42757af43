// Bypass write of aggregated rows

module gna_comb_bypass
  import gna_pkg::*;
#(
    localparam int unsigned MapWidth = MaxOutputs / BlockBytes,
    localparam int unsigned LineWidth = AddrWidth - 6,
    localparam int unsigned AddrLowWidth = AddrWidth / 2,
    localparam int unsigned AddrHighWidth = AddrWidth - AddrLowWidth
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            enable_i,
    input  logic                            bitmap_en_i,
    input  logic      [BlockCountWidth-1:0] blocks_i,
    input  logic      [      OutputWidth:0] outputs_i,
    input  addr_t                           out_addr_i,
    input  logic      [               31:0] out_stride_i,
    input  addr_t                           out_bitmap_addr_i,
    // Tiles from the ABC
    input  logic                            tile_valid_i,
    output logic                            tile_ready_o,
    input  vertex_t                         tile_first_i,
    input  logic      [      TileWidth-1:0] tile_vertices_i,
    // ABC reads
    output logic                            rd_valid_o,
    output abc_addr_t                       rd_addr_o,
    input  beat_t                           rd_data_i,
    output logic                            release_o,
    // Write-back
    input  logic      [                3:0] row_credit_i,
    input  logic      [                4:0] bitmap_credit_i,
    output logic                            row_reserve_o,
    output logic                            bitmap_reserve_o,
    output logic                            push_o,
    output logic      [      LineWidth-1:0] push_line_o,
    output logic      [                2:0] push_units_o,
    output logic                            push_tile_last_o,
    output beat_t                           push_data_o,
    output logic                            map_valid_o,
    output addr_t                           map_addr_o,
    output logic      [       MapWidth-1:0] map_o,
    output logic                            map_end_o,
    output logic                            map_tile_last_o,
    output logic                            held_o,
    output logic                            idle_o
);

  typedef enum logic [1:0] {
    BypassIdle,
    BypassBase,
    BypassRun
  } bypass_state_e;

  typedef struct packed {
    logic [LineWidth-1:0]       line;
    logic [2:0]                 quarters;
    logic [BlockCountWidth-1:0] block;
    logic                       row_end;
    logic                       tile_last;
    addr_t                      map_addr;
  } read_t;

  bypass_state_e                       state_q;

  addr_t                               mul_acc_q;
  addr_t                               mul_cand_q;
  vertex_t                             mul_plier_q;
  logic                                mul_carry_q;
  logic          [      TileWidth-1:0] left_q;
  logic          [BlockCountWidth-1:0] block_q;
  abc_addr_t                           addr_q;
  addr_t                               row_addr_q;
  logic                                row_carry_q;
  addr_t                               block_addr_q;
  logic                                block_carry_q;
  addr_t                               map_addr_q;
  vertex_t                             map_first_q;
  logic          [     AddrLowWidth:0] map_low_q;
  logic          [      OutputWidth:0] channels_q;
  read_t         [                2:0] read_q;
  logic          [                2:0] read_valid_q;
  beat_t                               data_q;

  // Pass geometry and write-back credits, registered
  logic                                enable_q;
  logic                                bitmap_en_q;
  logic          [BlockCountWidth-1:0] last_block_q;
  logic          [               31:0] stride_q;
  logic          [                3:0] row_credit_q;
  logic          [                4:0] bitmap_credit_q;
  logic                                row_taken_q;
  logic                                bitmap_taken_q;
  logic                                bitmap_take;

  logic                                row_end;
  logic                                tile_end;
  logic                                line_end;
  logic                                issue;
  read_t                               read;
  addr_t                               map_offset;
  addr_t                               tile_map_addr;
  logic          [     AddrLowWidth:0] mul_low;
  addr_t                               mul_product;
  logic          [     AddrLowWidth:0] row_low;
  logic          [  AddrHighWidth-1:0] row_high;
  logic          [     AddrLowWidth:0] block_low;
  logic          [  AddrHighWidth-1:0] block_high;

  // Register the pass geometry, which holds for the whole pass, and the write-back's
  // credits. A credit count is a cycle old and does not yet show the reservation of the
  // cycle before, which is taken off here.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q        <= 1'b0;
      bitmap_en_q     <= 1'b0;
      last_block_q    <= '0;
      stride_q        <= '0;
      row_credit_q    <= '0;
      bitmap_credit_q <= '0;
      row_taken_q     <= 1'b0;
      bitmap_taken_q  <= 1'b0;
    end else begin
      enable_q        <= enable_i;
      bitmap_en_q     <= bitmap_en_i;
      last_block_q    <= blocks_i - 1'b1;
      stride_q        <= out_stride_i;
      row_credit_q    <= row_credit_i;
      bitmap_credit_q <= bitmap_credit_i;
      row_taken_q     <= issue;
      bitmap_taken_q  <= bitmap_reserve_o;
    end
  end

  // Wait for the last beat of the previous tile to be read, not for its write-back stage
  assign tile_ready_o = enable_q && (state_q == BypassIdle) && (read_valid_q[1:0] == '0);

  assign row_end = block_q == last_block_q;
  assign tile_end = row_end && (left_q == TileWidth'(1));
  assign line_end = tile_end || (map_addr_q[5:3] == 3'd7);
  assign bitmap_take = row_end && line_end && bitmap_en_q;
  assign issue = (state_q == BypassRun) && (row_credit_q > 4'(row_taken_q))
              && (!bitmap_take || (bitmap_credit_q > 5'(bitmap_taken_q)));

  // Multiply with the carry between the halves of the product a step behind, and add the
  // last carry on leaving the multiply
  assign mul_low = {1'b0, mul_acc_q[AddrLowWidth-1:0]} + {1'b0, mul_cand_q[AddrLowWidth-1:0]};
  assign mul_product = {
    mul_acc_q[AddrWidth-1:AddrLowWidth] + AddrHighWidth'(mul_carry_q), mul_acc_q[AddrLowWidth-1:0]
  };

  // Add the tile's bitmap offset in halves, the low half in each cycle of BypassBase and the
  // high half with its carry on leaving. A tile that leaves BypassBase after one cycle starts
  // at vertex 0, and the low half loaded in BypassIdle is then already the sum.
  assign map_offset = addr_t'({map_first_q, 3'b000});
  assign tile_map_addr = {
    map_addr_q[AddrWidth-1:AddrLowWidth] + map_offset[AddrWidth-1:AddrLowWidth]
        + AddrHighWidth'(map_low_q[AddrLowWidth]),
    map_low_q[AddrLowWidth-1:0]
  };

  // Step the row and block addresses in halves, with the carry between the halves a step
  // behind. The carry of the last step is added to the high half where the line is read.
  assign row_low = {1'b0, row_addr_q[AddrLowWidth-1:0]} + {1'b0, stride_q[AddrLowWidth-1:0]};
  assign row_high = row_addr_q[AddrWidth-1:AddrLowWidth]
      + AddrHighWidth'(stride_q[31:AddrLowWidth]) + AddrHighWidth'(row_carry_q);
  assign block_low = {1'b0, block_addr_q[AddrLowWidth-1:0]} + (AddrLowWidth + 1)'(BlockBytes);
  assign block_high = block_addr_q[AddrWidth-1:AddrLowWidth] + AddrHighWidth'(block_carry_q);

  // Walk the rows and their blocks, with the tile's row address found by shift and add
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      state_q       <= BypassIdle;
      mul_acc_q     <= '0;
      mul_cand_q    <= '0;
      mul_plier_q   <= '0;
      mul_carry_q   <= 1'b0;
      left_q        <= '0;
      block_q       <= '0;
      addr_q        <= '0;
      row_addr_q    <= '0;
      row_carry_q   <= 1'b0;
      block_addr_q  <= '0;
      block_carry_q <= 1'b0;
      map_addr_q    <= '0;
      map_first_q   <= '0;
      map_low_q     <= '0;
      channels_q    <= '0;
    end else begin
      case (state_q)
        BypassIdle: begin
          if (tile_valid_i && tile_ready_o) begin
            state_q     <= BypassBase;
            mul_acc_q   <= out_addr_i;
            mul_cand_q  <= addr_t'(out_stride_i);
            mul_plier_q <= tile_first_i;
            mul_carry_q <= 1'b0;
            left_q      <= tile_vertices_i;
            map_addr_q  <= out_bitmap_addr_i;
            map_first_q <= tile_first_i;
            map_low_q   <= {1'b0, out_bitmap_addr_i[AddrLowWidth-1:0]};
          end
        end
        BypassBase: begin
          map_low_q <= {1'b0, map_addr_q[AddrLowWidth-1:0]} + {1'b0, map_offset[AddrLowWidth-1:0]};
          if (mul_plier_q == '0) begin
            state_q       <= BypassRun;
            row_addr_q    <= mul_product;
            row_carry_q   <= 1'b0;
            block_addr_q  <= mul_product;
            block_carry_q <= 1'b0;
            map_addr_q    <= tile_map_addr;
            block_q       <= '0;
            addr_q        <= '0;
            channels_q    <= outputs_i;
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
        BypassRun: begin
          if (issue) begin
            addr_q <= addr_q + 1'b1;
            if (tile_end) begin
              state_q <= BypassIdle;
            end else if (row_end) begin
              left_q        <= left_q - 1'b1;
              block_q       <= '0;
              row_addr_q    <= {row_high, row_low[AddrLowWidth-1:0]};
              row_carry_q   <= row_low[AddrLowWidth];
              block_addr_q  <= {row_high, row_low[AddrLowWidth-1:0]};
              block_carry_q <= row_low[AddrLowWidth];
              map_addr_q    <= map_addr_q + addr_t'(8);
              channels_q    <= outputs_i;
            end else begin
              block_q       <= block_q + 1'b1;
              block_addr_q  <= {block_high, block_low[AddrLowWidth-1:0]};
              block_carry_q <= block_low[AddrLowWidth];
              channels_q    <= channels_q - (OutputWidth + 1)'(BlockBytes);
            end
          end
        end
        default: state_q <= BypassIdle;
      endcase
    end
  end

  always_comb begin
    read.line      = {block_high, block_addr_q[AddrLowWidth-1:6]};
    read.quarters  = (channels_q >= (OutputWidth + 1)'(BlockBytes)) ? 3'd4 : 3'(channels_q >> 4);
    read.block     = block_q;
    read.row_end   = row_end;
    read.tile_last = tile_end;
    read.map_addr  = map_addr_q;
  end

  // Track the two-cycle read latency, then register the beat for the write-back
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[1:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_q[0] <= read;
    end
    if (read_valid_q[0]) begin
      read_q[1] <= read_q[0];
    end
    if (read_valid_q[1]) begin
      read_q[2] <= read_q[1];
      data_q    <= rd_data_i;
    end
  end

  // Flag a nonzero block, over the channels below D_OUT
  logic [        63:0] byte_used;
  logic                block_nonzero;
  logic [MapWidth-1:0] map_q;
  logic [MapWidth-1:0] map;

  always_comb begin
    for (int i = 0; i < BlockBytes; i++) begin
      byte_used[i] = (data_q[8*i+:8] != '0) && ((i / 16) < int'(read_q[2].quarters));
    end
  end

  assign block_nonzero = |byte_used;
  assign map = ((read_q[2].block == '0) ? '0 : map_q)
             | (MapWidth'(block_nonzero) << read_q[2].block);

  always_ff @(posedge clk_i) begin
    if (read_valid_q[2]) begin
      map_q <= map;
    end
  end

  assign rd_valid_o       = issue;
  assign rd_addr_o        = addr_q;
  assign release_o        = read_valid_q[1] && read_q[1].tile_last;
  assign row_reserve_o    = issue;
  assign bitmap_reserve_o = issue && bitmap_take;

  assign push_o           = read_valid_q[2];
  assign push_line_o      = read_q[2].line;
  assign push_units_o     = read_q[2].quarters;
  assign push_tile_last_o = read_q[2].tile_last;
  assign push_data_o      = data_q;

  assign map_valid_o      = read_valid_q[2] && read_q[2].row_end && bitmap_en_q;
  assign map_addr_o       = read_q[2].map_addr;
  assign map_o            = map;
  assign map_end_o        = read_q[2].tile_last;
  assign map_tile_last_o  = read_q[2].tile_last;

  assign held_o           = state_q != BypassIdle;
  assign idle_o           = (state_q == BypassIdle) && (read_valid_q == '0);

endmodule
