// Combination engine checks

module gna_comb_checker
  import gna_pkg::*;
#(
    localparam int unsigned ColBlockWidth = $clog2(MaxOutputs / ArrayDim + 1)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          stop_i,
    input logic                          pass_start_i,
    // Only some fields of the pass configuration are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_cfg_t                     cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          comb_idle_i,
    input logic      [ColBlockWidth-1:0] col_blocks_i,
    input logic                          perf_array_en_i,
    input logic                          perf_mac_i,
    input logic                          array_hold_i,
    // ABC
    input logic                          tile_valid_i,
    input logic                          tile_ready_i,
    input vertex_t                       tile_first_i,
    input logic      [    TileWidth-1:0] tile_vertices_i,
    input logic                          abc_rd_valid_i,
    input logic                          release_valid_i,
    input logic                          tile_held_i,
    input logic                          underrun_i,
    // Reads
    input logic                          rd_req_valid_i,
    input logic                          rd_req_ready_i,
    input addr_t                         rd_req_addr_i,
    input logic      [ReqBeatsWidth-1:0] rd_req_beats_m1_i,
    input read_tag_t                     rd_req_tag_i,
    // Writes
    input logic                          wr_req_valid_i,
    input logic                          wr_req_ready_i,
    input addr_t                         wr_req_addr_i,
    input logic      [ReqBeatsWidth-1:0] wr_req_beats_m1_i,
    input logic                          wr_data_valid_i,
    input logic                          wr_data_ready_i,
    input beat_t                         wr_data_i,
    input strb_t                         wr_strb_i,
    input logic                          wr_data_last_i,
    input logic                          wr_data_bitmap_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (rst_ni !== 1'b1);

  // Request and data handshakes hold until taken, unless the job stops
  rd_req_stable :
  assert property (rd_req_valid_i && !rd_req_ready_i && !stop_i |=>
                   stop_i || (rd_req_valid_i && $stable(
      rd_req_addr_i
  ) && $stable(
      rd_req_beats_m1_i
  ) && $stable(
      rd_req_tag_i
  )))
  else $error("gna_comb: read request changed before it was taken");

  wr_req_stable :
  assert property (wr_req_valid_i && !wr_req_ready_i && !stop_i |=>
                   stop_i || (wr_req_valid_i && $stable(
      wr_req_addr_i
  ) && $stable(
      wr_req_beats_m1_i
  )))
  else $error("gna_comb: write request changed before it was taken");

  wr_data_stable :
  assert property (wr_data_valid_i && !wr_data_ready_i |=> wr_data_valid_i && $stable(
      wr_data_i
  ) && $stable(
      wr_strb_i
  ) && $stable(
      wr_data_last_i
  ))
  else $error("gna_comb: write data changed before it was taken");

  rd_req_aligned :
  assert property (rd_req_valid_i |-> rd_req_addr_i[5:0] == '0)
  else $error("gna_comb: unaligned read request");

  wr_req_aligned :
  assert property (wr_req_valid_i |-> wr_req_addr_i[5:0] == '0)
  else $error("gna_comb: unaligned write request");

  wr_strobes :
  assert property (wr_data_valid_i |-> wr_strb_i != '0)
  else $error("gna_comb: write beat without strobes");

  // ABC reads only while a tile is held, and prefetch always ahead of the array
  abc_read_held :
  assert property (abc_rd_valid_i |-> tile_held_i)
  else $error("gna_comb: ABC read without a held tile");

  abc_release_held :
  assert property (release_valid_i |-> tile_held_i || $past(tile_held_i, 2))
  else $error("gna_comb: ABC release without a tile");

  prefetch_in_time :
  assert property (!underrun_i)
  else $error("gna_comb: array row started a block that was not prefetched");

  busy_with_tile :
  assert property (tile_held_i |-> !comb_idle_i)
  else $error("gna_comb: idle while holding a tile");

  // What the proof of the array feed assumes of its configuration and tiles
  localparam int unsigned BlockShift = $clog2(BlockBytes);
  localparam logic [FeatureWidth-1:0] BlockRound = FeatureWidth'(BlockBytes - 1);

  logic                       array_tile;
  logic [BlockCountWidth-1:0] row_blocks;

  assign array_tile = tile_held_i && (cfg_i.comb_mode != COMB_BYPASS);
  assign row_blocks = BlockCountWidth'((cfg_i.features + BlockRound) >> BlockShift);

  array_row_length :
  assert property (array_tile |-> (cfg_i.features[3:0] == '0)
                   && (cfg_i.features >= FeatureWidth'(16))
                   && (cfg_i.features <= FeatureWidth'(MaxFeatures))
                   && (cfg_i.blocks_per_row == row_blocks))
  else
    $error(
        "gna_comb: array pass of %0d features in %0d blocks", cfg_i.features, cfg_i.blocks_per_row
    );

  array_col_blocks :
  assert property (array_tile |-> (col_blocks_i != '0)
                   && (col_blocks_i <= ColBlockWidth'(MaxOutputs / ArrayDim)))
  else $error("gna_comb: array pass of %0d column blocks", col_blocks_i);

  // The loader's column blocks follow a cycle after the flush
  config_held :
  assert property (!comb_idle_i && !stop_i && !pass_start_i |=> stop_i || pass_start_i || ($stable(
      cfg_i.features
  ) && $stable(
      cfg_i.blocks_per_row
  ) && $stable(
      cfg_i.comb_mode
  ) && $stable(
      col_blocks_i
  )))
  else $error("gna_comb: pass configuration changed while the engine was busy");

  // The hold copies at the loads clear on the second cycle of a stop, while the clock
  // gate is still held open
  stop_two_cycles :
  assert property ($rose(stop_i) |=> stop_i)
  else $error("gna_comb: stop of one cycle");

  tile_not_empty :
  assert property (tile_valid_i |-> tile_vertices_i != '0)
  else $error("gna_comb: tile without vertices");

  // The array is switched off once the last operands have drained, counting only the
  // cycles in which it is not held. Both counter flags come a cycle late, so the array
  // is enabled again in the cycle that reports the next operands.
  logic [6:0] quiet_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || perf_mac_i) begin
      quiet_q <= '0;
    end else if ((quiet_q != 7'd127) && !array_hold_i) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  array_drains :
  assert property (quiet_q >= 7'(2 * ArrayDim) && !perf_mac_i |-> !perf_array_en_i)
  else $error("gna_comb: array still enabled %0d cycles after its last operands", quiet_q);

  // Writes stay inside D_OUT and inside the tiles handed over
`ifndef SYNTHESIS
  addr_t  write_addr_q[$];
  longint tiles_end;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pass_start_i) begin
      write_addr_q.delete();
      tiles_end <= longint'(cfg_i.first);
    end else begin
      if (tile_valid_i && tile_ready_i) begin
        tiles_end <= longint'(tile_first_i) + longint'(tile_vertices_i);
      end
      if (wr_req_valid_i && wr_req_ready_i) begin
        write_addr_q.push_back(wr_req_addr_i);
      end
      if (wr_data_valid_i && wr_data_ready_i && (write_addr_q.size() != 0)) begin
        longint addr;
        longint offset;
        longint vertex;
        addr = longint'(write_addr_q.pop_front());
        for (int i = 0; i < BeatBytes; i++) begin
          if (wr_strb_i[i]) begin
            if (wr_data_bitmap_i) begin
              offset = addr + longint'(i) - longint'(cfg_i.out_bitmap_addr);
              vertex = offset / 8;
              write_bitmap_in_pass :
              assert ((offset >= 0) && (vertex >= longint'(cfg_i.first)) && (vertex < tiles_end))
              else $error("gna_comb: bitmap write outside the tiles at %h", addr + longint'(i));
            end else begin
              offset = addr + longint'(i) - longint'(cfg_i.out_addr);
              vertex = offset / longint'(cfg_i.out_stride);
              write_row_in_pass :
              assert ((offset >= 0) && (vertex >= longint'(cfg_i.first)) && (vertex < tiles_end)
                      && ((offset % longint'(cfg_i.out_stride)) < longint'(cfg_i.outputs)))
              else
                $error("gna_comb: row write outside D_OUT or the tiles at %h", addr + longint'(i));
            end
          end
        end
      end
    end
  end
`endif

endmodule

bind gna_comb gna_comb_checker u_comb_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .stop_i           (stop),
    .pass_start_i     (pass_start),
    .cfg_i            (pass_cfg),
    .comb_idle_i      (ctrl.comb_idle),
    .col_blocks_i     (col_blocks),
    .perf_array_en_i  (ctrl.perf_array_en),
    .perf_mac_i       (ctrl.perf_mac),
    .array_hold_i     (u_array.held[0][0]),
    .tile_valid_i     (abc.tile_valid),
    .tile_ready_i     (abc.tile_ready),
    .tile_first_i     (abc.tile_first),
    .tile_vertices_i  (abc.tile_vertices),
    .abc_rd_valid_i   (abc.rd_valid),
    .release_valid_i  (abc.release_valid),
    .tile_held_i      (tile_held),
    .underrun_i       (underrun),
    .rd_req_valid_i   (mem_rd.req_valid),
    .rd_req_ready_i   (mem_rd.req_ready),
    .rd_req_addr_i    (mem_rd.req_addr),
    .rd_req_beats_m1_i(mem_rd.req_beats_m1),
    .rd_req_tag_i     (mem_rd.req_tag),
    .wr_req_valid_i   (mem_wr.req_valid),
    .wr_req_ready_i   (mem_wr.req_ready),
    .wr_req_addr_i    (mem_wr.req_addr),
    .wr_req_beats_m1_i(mem_wr.req_beats_m1),
    .wr_data_valid_i  (mem_wr.data_valid),
    .wr_data_ready_i  (mem_wr.data_ready),
    .wr_data_i        (mem_wr.data),
    .wr_strb_i        (mem_wr.strb),
    .wr_data_last_i   (mem_wr.data_last),
    .wr_data_bitmap_i (data_bitmap)
);
