// Write-back of output rows and bitmaps

module gna_comb_out
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    parameter int unsigned RowDepth = 64,
    parameter int unsigned BypassDepth = 8,
    parameter int unsigned BitmapDepth = 16,
    localparam int unsigned CountWidth = $clog2(Dim + 1),
    localparam int unsigned ColBlockWidth = $clog2(MaxOutputs / Dim + 1),
    localparam int unsigned MapWidth = MaxOutputs / BlockBytes,
    localparam int unsigned LineWidth = AddrWidth - 6,
    localparam int unsigned RowCreditWidth = $clog2(RowDepth + 1),
    localparam int unsigned MapCreditWidth = $clog2(BitmapDepth + 1),
    localparam int unsigned BypassCreditWidth = $clog2(BypassDepth + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               flush_i,
    input  logic                               start_i,
    input  logic                               stop_i,
    input  logic                               bypass_i,
    input  logic                               bitmap_en_i,
    input  logic  [        OutputWidth:0]      outputs_i,
    input  logic  [                 31:0]      out_stride_i,
    // Group descriptors from the scheduler
    input  logic                               desc_push_i,
    input  addr_t                              desc_row_addr_i,
    input  addr_t                              desc_bitmap_addr_i,
    input  logic  [        TileWidth-1:0]      desc_offset_i,
    input  logic  [    ColBlockWidth-1:0]      desc_col_block_i,
    input  logic  [       CountWidth-1:0]      desc_count_i,
    input  logic                               desc_last_block_i,
    input  logic                               desc_tile_last_i,
    output logic                               desc_room_o,
    // Deskewed vertices from the array
    input  logic                               vertex_valid_i,
    input  logic                               vertex_first_i,
    input  logic  [              Dim-1:0][7:0] vertex_data_i,
    // Reservations
    input  logic                               reserve_i,
    input  logic  [       CountWidth-1:0]      reserve_rows_i,
    input  logic  [                  3:0]      reserve_bitmaps_i,
    output logic  [   RowCreditWidth-1:0]      row_credit_o,
    output logic  [   MapCreditWidth-1:0]      bitmap_credit_o,
    // Bypass rows and bitmaps
    input  logic                               bypass_reserve_i,
    input  logic                               bypass_bitmap_reserve_i,
    output logic  [BypassCreditWidth-1:0]      bypass_credit_o,
    input  logic                               bypass_push_i,
    input  logic  [        LineWidth-1:0]      bypass_line_i,
    input  logic  [                  2:0]      bypass_units_i,
    input  logic                               bypass_tile_last_i,
    input  beat_t                              bypass_data_i,
    input  logic                               bypass_map_valid_i,
    input  addr_t                              bypass_map_addr_i,
    input  logic  [         MapWidth-1:0]      bypass_map_i,
    input  logic                               bypass_map_end_i,
    input  logic                               bypass_map_tile_last_i,
    // Memory writes
    output logic                               req_valid_o,
    input  logic                               req_ready_i,
    output addr_t                              req_addr_o,
    output logic  [    ReqBeatsWidth-1:0]      req_beats_m1_o,
    output logic                               data_valid_o,
    input  logic                               data_ready_i,
    output beat_t                              data_o,
    output strb_t                              strb_o,
    output logic                               data_last_o,
    output logic                               data_bitmap_o,
    output logic  [      WrMarkWidth-1:0]      data_mark_o,
    input  logic                               sent_valid_i,
    input  logic  [      WrMarkWidth-1:0]      sent_mark_i,
    input  logic                               rsp_valid_i,
    input  logic                               rsp_err_i,
    output logic                               tile_done_o,
    output logic                               idle_o
);

  localparam int unsigned DescWidth = 2 * AddrWidth + TileWidth + ColBlockWidth + CountWidth + 2;
  localparam int unsigned HalfWidth = 8 * Dim;
  localparam int unsigned RowEntryWidth = LineWidth + 3 + HalfWidth;
  localparam int unsigned BypassEntryWidth = LineWidth + 4 + BeatWidth;
  localparam int unsigned BitmapEntryWidth = LineWidth + 9 + 8 * MapWidth;
  localparam int unsigned QueueEntryWidth = BeatWidth + BeatBytes + 2;
  localparam int unsigned BlockShift = $clog2(BlockBytes / Dim);

  typedef struct packed {
    addr_t                    row_addr;
    addr_t                    bitmap_addr;
    logic [TileWidth-1:0]     offset;
    logic [ColBlockWidth-1:0] col_block;
    logic [CountWidth-1:0]    count;
    logic                     last_block;
    logic                     tile_last;
  } desc_t;

  // Credits keep the FIFOs below from filling, and their own checker flags a push when full
  /* verilator lint_off PINCONNECTEMPTY */

  // Register the pass settings and the stop, since their ports have half a
  // period and each reaches an output through the request logic
  logic                 bypass_q;
  logic                 bitmap_en_q;
  logic [OutputWidth:0] outputs_q;
  logic [         31:0] out_stride_q;
  logic                 stop_q;
  logic                 stopped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bypass_q     <= 1'b0;
      bitmap_en_q  <= 1'b0;
      outputs_q    <= '0;
      out_stride_q <= '0;
      stop_q       <= 1'b0;
    end else begin
      bypass_q     <= bypass_i;
      bitmap_en_q  <= bitmap_en_i;
      outputs_q    <= outputs_i;
      out_stride_q <= out_stride_i;
      stop_q       <= stop_i;
    end
  end

  // Note a stop until the next pass starts
  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      stopped_q <= 1'b0;
    end else if (stop_i) begin
      stopped_q <= 1'b1;
    end
  end

  // Take the vertices through a register slice
  logic                vertex_valid_q;
  logic                vertex_first_q;
  logic [Dim-1:0][7:0] vertex_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      vertex_valid_q <= 1'b0;
    end else begin
      vertex_valid_q <= vertex_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      vertex_first_q <= 1'b0;
    end else if (vertex_valid_i) begin
      vertex_first_q <= vertex_first_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vertex_valid_i) begin
      vertex_data_q <= vertex_data_i;
    end
  end

  // Queue the group descriptors
  desc_t desc_head;
  desc_t desc_q;
  desc_t desc;
  logic  desc_empty;
  logic  desc_full;
  logic  desc_pop;

  gna_fifo #(
      .Width(DescWidth),
      .Depth(4)
  ) u_desc_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .push_i(desc_push_i),
      .wdata_i({
        desc_row_addr_i,
        desc_bitmap_addr_i,
        desc_offset_i,
        desc_col_block_i,
        desc_count_i,
        desc_last_block_i,
        desc_tile_last_i
      }),
      .full_o(desc_full),
      .pop_i(desc_pop),
      .rdata_o(desc_head),
      .empty_o(desc_empty),
      .count_o()
  );

  assign desc_room_o = !desc_full;
  assign desc_pop    = vertex_valid_q && vertex_first_q;
  assign desc        = vertex_first_q ? desc_head : desc_q;

  // Step the vertex addresses
  localparam int unsigned RowLowWidth = AddrWidth / 2;
  localparam int unsigned RowHighWidth = AddrWidth - RowLowWidth;

  addr_t                  row_next_q;
  addr_t                  map_addr_q;
  logic  [ TileWidth-1:0] offset_q;
  logic  [CountWidth-1:0] index_q;
  logic  [ AddrWidth-1:5] row_addr;
  addr_t                  map_addr;
  logic  [ TileWidth-1:0] offset;
  logic  [CountWidth-1:0] index;
  addr_t                  row_step_first;
  addr_t                  row_step_next;

  // Add the stride in halves, the high half for either carry of the low half
  function automatic addr_t add_stride(addr_t addr, logic [31:0] stride);
    logic [RowLowWidth:0] low;
    logic [RowHighWidth-1:0] high;
    logic [RowHighWidth-1:0] high_carry;
    low = {1'b0, addr[RowLowWidth-1:0]} + {1'b0, stride[RowLowWidth-1:0]};
    high = addr[AddrWidth-1:RowLowWidth] + RowHighWidth'(stride[31:RowLowWidth]);
    high_carry = addr[AddrWidth-1:RowLowWidth] + RowHighWidth'(stride[31:RowLowWidth])
        + RowHighWidth'(1);
    return {low[RowLowWidth] ? high_carry : high, low[RowLowWidth-1:0]};
  endfunction

  // Step the address a vertex ahead from both sources, which keeps the adders
  // off the row queue and the descriptor select after them
  assign row_step_first = add_stride(desc_head.row_addr, out_stride_q);
  assign row_step_next = add_stride(row_next_q, out_stride_q);

  assign row_addr = vertex_first_q ? desc_head.row_addr[AddrWidth-1:5] : row_next_q[AddrWidth-1:5];
  assign map_addr = vertex_first_q ? desc_head.bitmap_addr : map_addr_q + addr_t'(8);
  assign offset = vertex_first_q ? desc_head.offset : offset_q + 1'b1;
  assign index = vertex_first_q ? '0 : index_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (vertex_valid_q) begin
      desc_q     <= desc;
      row_next_q <= vertex_first_q ? row_step_first : row_step_next;
      map_addr_q <= map_addr;
      offset_q   <= offset;
      index_q    <= index;
    end
  end

  // Mask channels at and above D_OUT
  logic [OutputWidth:0] channels_left;
  logic                 narrow;
  logic [      Dim-1:0] byte_used;
  logic                 nonzero;
  logic                 vertex_end;

  assign channels_left = outputs_q - ((OutputWidth + 1)'(desc.col_block) << $clog2(Dim));
  assign narrow        = channels_left < (OutputWidth + 1)'(Dim);
  assign vertex_end    = (index + 1'b1) == desc.count;

  always_comb begin
    for (int i = 0; i < Dim; i++) begin
      byte_used[i] = (vertex_data_q[i] != '0) && (!narrow || (i < Dim / 2));
    end
  end
  assign nonzero = |byte_used;

  // Queue the row beats
  logic                          row_push;
  logic                          row_empty;
  logic                          row_pop;
  logic [$clog2(RowDepth+1)-1:0] row_count;
  logic [         LineWidth-1:0] row_line;
  logic                          row_half;
  logic                          row_narrow;
  logic                          row_tile_last;
  logic [         HalfWidth-1:0] row_data;

  assign row_push = vertex_valid_q && !bypass_q;

  gna_fifo #(
      .Width(RowEntryWidth),
      .Depth(RowDepth)
  ) u_row_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(flush_i),
      .push_i(row_push),
      .wdata_i({
        row_addr[AddrWidth-1:6], row_addr[5], narrow, desc.tile_last && vertex_end, vertex_data_q
      }),
      .full_o(),
      .pop_i(row_pop),
      .rdata_o({row_line, row_half, row_narrow, row_tile_last, row_data}),
      .empty_o(row_empty),
      .count_o(row_count)
  );

  // Merge the half-block flag into the tile bitmap
  logic                          map_valid_q;
  logic                          map_nonzero_q;
  logic                          map_first_q;
  logic                          map_last_q;
  logic      [ColBlockWidth-1:0] map_block_q;
  abc_addr_t                     map_offset_q;
  addr_t                         map_line_addr_q;
  logic                          map_end_q;
  logic                          map_tile_last_q;
  logic      [     MapWidth-1:0] map_rdata;
  logic      [     MapWidth-1:0] map_merged;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      map_valid_q <= 1'b0;
    end else begin
      map_valid_q <= vertex_valid_q && !bypass_q && bitmap_en_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vertex_valid_q) begin
      map_nonzero_q   <= nonzero;
      map_first_q     <= desc.col_block == '0;
      map_last_q      <= desc.last_block;
      map_block_q     <= desc.col_block;
      map_offset_q    <= AbcAddrWidth'(offset);
      map_line_addr_q <= map_addr;
      map_end_q       <= vertex_end;
      map_tile_last_q <= desc.tile_last && vertex_end;
    end
  end

  gna_ram_1r1w #(
      .Depth(AbcBlocks),
      .Width(MapWidth)
  ) u_map (
      .clk_i  (clk_i),
      .we_i   (map_valid_q && !map_last_q),
      .waddr_i(map_offset_q),
      .wdata_i(map_merged),
      .re_i   (vertex_valid_q && !bypass_q && bitmap_en_q),
      .raddr_i(AbcAddrWidth'(offset)),
      .rdata_o(map_rdata)
  );

  assign map_merged = (map_first_q ? '0 : map_rdata)
                    | (MapWidth'(map_nonzero_q) << (map_block_q >> BlockShift));

  // Gather the bitmaps of one 64-byte line
  logic                                            line_valid;
  // Bitmap words are 8-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t                                           line_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [             MapWidth-1:0]               line_map;
  logic                                            line_end;
  logic                                            line_tile_last;
  logic  [                      7:0]               line_mask_q;
  logic  [                      7:0][MapWidth-1:0] line_maps_q;
  logic  [                      7:0]               line_mask;
  logic  [                      7:0][MapWidth-1:0] line_maps;
  logic                                            line_push;
  logic                                            map_empty;
  logic                                            map_pop;
  logic  [$clog2(BitmapDepth+1)-1:0]               map_count;
  logic  [            LineWidth-1:0]               map_out_line;
  logic  [                      7:0]               map_out_mask;
  logic  [                      7:0][MapWidth-1:0] map_out_maps;
  logic                                            map_out_tile_last;

  assign line_valid     = bypass_q ? bypass_map_valid_i : (map_valid_q && map_last_q);
  assign line_addr      = bypass_q ? bypass_map_addr_i : map_line_addr_q;
  assign line_map       = bypass_q ? bypass_map_i : map_merged;
  assign line_end       = bypass_q ? bypass_map_end_i : map_end_q;
  assign line_tile_last = bypass_q ? bypass_map_tile_last_i : map_tile_last_q;

  always_comb begin
    line_mask = line_mask_q;
    line_maps = line_maps_q;
    line_mask[line_addr[5:3]] = 1'b1;
    line_maps[line_addr[5:3]] = line_map;
  end

  assign line_push = line_valid && (line_end || (line_addr[5:3] == 3'd7));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      line_mask_q <= '0;
    end else if (line_valid) begin
      line_mask_q <= line_push ? '0 : line_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_valid) begin
      line_maps_q <= line_maps;
    end
  end

  gna_fifo #(
      .Width(BitmapEntryWidth),
      .Depth(BitmapDepth)
  ) u_map_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (line_push),
      .wdata_i({line_addr[AddrWidth-1:6], line_mask, line_maps, line_tile_last}),
      .full_o (),
      .pop_i  (map_pop),
      .rdata_o({map_out_line, map_out_mask, map_out_maps, map_out_tile_last}),
      .empty_o(map_empty),
      .count_o(map_count)
  );

  // Queue the bypass rows
  logic                              bypass_empty;
  logic                              bypass_pop;
  logic  [$clog2(BypassDepth+1)-1:0] bypass_count;
  logic  [            LineWidth-1:0] bypass_out_line;
  logic  [                      2:0] bypass_out_units;
  logic                              bypass_out_tile_last;
  beat_t                             bypass_out_data;

  gna_fifo #(
      .Width(BypassEntryWidth),
      .Depth(BypassDepth)
  ) u_bypass_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (bypass_push_i),
      .wdata_i({bypass_line_i, bypass_units_i, bypass_tile_last_i, bypass_data_i}),
      .full_o (),
      .pop_i  (bypass_pop),
      .rdata_o({bypass_out_line, bypass_out_units, bypass_out_tile_last, bypass_out_data}),
      .empty_o(bypass_empty),
      .count_o(bypass_count)
  );

  // Count free entries less the ones already promised
  logic [RowCreditWidth-1:0]    row_promised_q;
  logic [MapCreditWidth-1:0]    map_promised_q;
  logic [BypassCreditWidth-1:0] bypass_promised_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      row_promised_q    <= '0;
      map_promised_q    <= '0;
      bypass_promised_q <= '0;
    end else begin
      row_promised_q <= row_promised_q + (reserve_i ? RowCreditWidth'(reserve_rows_i) : '0)
                      - RowCreditWidth'(row_push);
      map_promised_q <= map_promised_q + (reserve_i ? MapCreditWidth'(reserve_bitmaps_i) : '0)
                      + MapCreditWidth'(bypass_bitmap_reserve_i) - MapCreditWidth'(line_push);
      bypass_promised_q <= bypass_promised_q + BypassCreditWidth'(bypass_reserve_i)
                         - BypassCreditWidth'(bypass_push_i);
    end
  end

  assign row_credit_o    = RowCreditWidth'(RowDepth) - row_count - row_promised_q;
  assign bitmap_credit_o = MapCreditWidth'(BitmapDepth) - map_count - map_promised_q;
  assign bypass_credit_o = BypassCreditWidth'(BypassDepth) - bypass_count - bypass_promised_q;

  // Pick rows or bitmaps for the next request, holding a request until taken
  logic queue_full;
  logic queue_empty;
  logic queue_push;
  logic rows_ready;
  logic pick_map;
  logic pick_map_q;
  logic waiting_q;
  logic favour_map_q;
  logic row_tile_done;
  logic map_tile_done;
  beat_t beat_data;
  strb_t beat_strb;
  logic beat_tile_last;
  logic [LineWidth-1:0] beat_line;
  logic [Dim-1:0] half_strb;

  assign rows_ready = bypass_q ? !bypass_empty : !row_empty;

  always_comb begin
    if (waiting_q) begin
      pick_map = pick_map_q;
    end else if (rows_ready && !map_empty) begin
      pick_map = favour_map_q;
    end else begin
      pick_map = !map_empty;
    end
  end

  assign req_valid_o    = !stop_q && !queue_full && (rows_ready || !map_empty);
  assign req_beats_m1_o = '0;
  assign queue_push     = req_valid_o && req_ready_i;
  assign row_pop        = queue_push && !pick_map && !bypass_q;
  assign bypass_pop     = queue_push && !pick_map && bypass_q;
  assign map_pop        = queue_push && pick_map;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      waiting_q    <= 1'b0;
      pick_map_q   <= 1'b0;
      favour_map_q <= 1'b0;
    end else begin
      waiting_q  <= req_valid_o && !req_ready_i;
      pick_map_q <= pick_map;
      if (queue_push) begin
        favour_map_q <= !pick_map;
      end
    end
  end

  // Format the chosen entry as a beat
  assign half_strb = row_narrow ? {{(Dim / 2) {1'b0}}, {(Dim / 2) {1'b1}}} : {Dim{1'b1}};

  always_comb begin
    beat_data = '0;
    beat_strb = '0;
    if (pick_map) begin
      beat_line      = map_out_line;
      beat_tile_last = map_out_tile_last;
      for (int i = 0; i < 8; i++) begin
        beat_data[64*i+:64] = 64'(map_out_maps[i]);
        beat_strb[8*i+:8]   = {8{map_out_mask[i]}};
      end
    end else if (bypass_q) begin
      beat_line      = bypass_out_line;
      beat_tile_last = bypass_out_tile_last;
      beat_data      = bypass_out_data;
      for (int i = 0; i < 4; i++) begin
        beat_strb[16*i+:16] = {16{bypass_out_units > 3'(i)}};
      end
    end else begin
      beat_line      = row_line;
      beat_tile_last = row_tile_last;
      beat_data      = {(BeatWidth / HalfWidth) {row_data}};
      beat_strb      = BeatBytes'(half_strb) << (row_half ? Dim : 0);
    end
  end

  assign req_addr_o = {beat_line, 6'b000000};

  /* verilator lint_on PINCONNECTEMPTY */

  // Data beats follow their accepted requests
  logic [QueueEntryWidth-1:0] queue_head;
  logic                       data_tile_last;

  /* verilator lint_off PINCONNECTEMPTY */
  gna_fifo #(
      .Width(QueueEntryWidth),
      .Depth(2)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (queue_push),
      .wdata_i({pick_map, beat_tile_last, beat_strb, beat_data}),
      .full_o (queue_full),
      .pop_i  (data_valid_o && data_ready_i),
      .rdata_o(queue_head),
      .empty_o(queue_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign data_valid_o = !queue_empty;
  assign {data_bitmap_o, data_tile_last, strb_o, data_o} = queue_head;
  assign data_last_o = 1'b1;

  // Mark each beat with its stream and the end of its tile
  always_comb begin
    data_mark_o = '0;
    data_mark_o[BitmapBeatMark] = data_bitmap_o;
    data_mark_o[TileLastMark] = data_tile_last;
  end

  // A tile counts once every row and bitmap burst of it has an OKAY response.
  // Each request is a single beat, and responses come in request order, which
  // is also the order in which beats are reported, so the marks of reported
  // beats, queued in order, name the beat that each response answers. A stop
  // drops only beats that are never reported, so a tile with a dropped beat
  // never completes, and the next pass start flushes the marks it leaves.

  // Register the beat reports and the responses, since their ports have half a period
  logic                   sent_valid_q;
  logic [WrMarkWidth-1:0] sent_mark_q;
  logic                   rsp_valid_q;
  logic                   rsp_err_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_valid_q <= 1'b0;
      rsp_valid_q  <= 1'b0;
    end else begin
      sent_valid_q <= sent_valid_i;
      rsp_valid_q  <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sent_valid_i) begin
      sent_mark_q <= sent_mark_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      rsp_err_q <= rsp_err_i;
    end
  end

  // Queue the marks of reported beats until their responses. A beat is
  // reported after its burst enters the 32-entry response queue of the memory
  // interface and answered once it leaves, and both paths pass one register
  // here, so no more than 32 marks wait.
  localparam int unsigned MarkDepth = 32;

  logic [WrMarkWidth-1:0] answered_mark;
  logic                   marks_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  gna_fifo #(
      .Width(WrMarkWidth),
      .Depth(MarkDepth)
  ) u_mark_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(start_i),
      .push_i (sent_valid_q),
      .wdata_i(sent_mark_q),
      .full_o (),
      .pop_i  (rsp_valid_q),
      .rdata_o(answered_mark),
      .empty_o(marks_empty),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Stop completing tiles of a stream for the rest of the pass at its first
  // error response, so that no tile after a failed burst counts either
  logic answered_map;
  logic answered_last;
  logic row_error_q;
  logic map_error_q;

  assign answered_map  = answered_mark[BitmapBeatMark];
  assign answered_last = rsp_valid_q && !rsp_err_q && answered_mark[TileLastMark];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      row_error_q <= 1'b0;
      map_error_q <= 1'b0;
    end else if (rsp_valid_q && rsp_err_q) begin
      row_error_q <= row_error_q || !answered_map;
      map_error_q <= map_error_q || answered_map;
    end
  end

  assign row_tile_done = answered_last && !answered_map && !row_error_q;
  assign map_tile_done = answered_last && answered_map && !map_error_q;

  // Pair the row and bitmap completions of each tile. The counts outlive a
  // stop, since bursts issued before it are still answered, and a pass start
  // clears what a stop left unpaired. After an error in one stream the count
  // of the other can wrap, which is harmless because it is never paired again
  // in that pass.
  logic [1:0] row_tiles_q;
  logic [1:0] map_tiles_q;

  assign tile_done_o = (row_tiles_q != '0) && (!bitmap_en_q || (map_tiles_q != '0));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      row_tiles_q <= '0;
      map_tiles_q <= '0;
    end else begin
      row_tiles_q <= row_tiles_q + 2'(row_tile_done) - 2'(tile_done_o);
      map_tiles_q <= map_tiles_q + 2'(map_tile_done) - 2'(tile_done_o && bitmap_en_q);
    end
  end

  // Stay busy while reported beats wait for responses, to keep a pass from
  // ending before its last tiles count
  assign idle_o = desc_empty && row_empty && map_empty && bypass_empty && queue_empty
               && !vertex_valid_q && !map_valid_q && (line_mask_q == '0) && !tile_done_o
               && !sent_valid_q && !rsp_valid_q
               && (stopped_q || (marks_empty && (row_tiles_q == '0) && (map_tiles_q == '0)));

endmodule
