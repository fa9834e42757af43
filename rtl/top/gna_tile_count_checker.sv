// Tile count checks of the top level

module gna_tile_count_checker
  import gna_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_n,
    // Stop of the memory interface
    input logic                           stop,
    // Write-back beats handed to the memory interface
    input logic                           back_taken,
    input logic       [  WrMarkWidth-1:0] back_mark,
    // Write address grants and W transfers
    input logic                           aw_grant,
    input wr_client_e                     aw_client,
    input logic       [ReqBeatsWidth-1:0] aw_beats_m1,
    input logic                           w_transfer,
    // Tile count of the combination engine
    input logic                           pass_start,
    input logic                           bitmap_en,
    input logic                           tile_done
);

  // A tile counts only once its last row beat and, with bitmaps, its last
  // bitmap beat have been transferred on W. The model below follows the
  // write-back beats from the client port to W by itself. A beat taken in a
  // stop or in the cycle after it is dropped, and a stop drops every kept beat
  // that no write address has been granted for.
`ifndef SYNTHESIS
  typedef struct {
    wr_client_e  client;
    int unsigned beats;
  } grant_t;

  logic [WrMarkWidth-1:0] kept_q[$];
  grant_t grants_q[$];
  int unsigned issued_q;
  int unsigned rows_written_q;
  int unsigned maps_written_q;
  int unsigned tiles_q;
  logic stop_q;

  always_ff @(posedge clk_i) begin
    if (rst_n !== 1'b1) begin
      kept_q.delete();
      grants_q.delete();
      issued_q <= 0;
      rows_written_q <= 0;
      maps_written_q <= 0;
      tiles_q <= 0;
      stop_q <= 1'b0;
    end else begin
      int unsigned issued;
      int unsigned rows_written;
      int unsigned maps_written;
      int unsigned tiles;
      grant_t head;
      issued = issued_q;
      rows_written = rows_written_q;
      maps_written = maps_written_q;
      tiles = tiles_q;
      stop_q <= stop;

      // Count the tiles of each pass from its start
      if (pass_start) begin
        rows_written = 0;
        maps_written = 0;
        tiles = 0;
      end

      // Follow one beat on W
      if (w_transfer) begin
        if (grants_q.size() == 0) begin
          $error("gna_top: W transfer without a granted write address");
        end else begin
          if (grants_q[0].client == WR_BACK) begin
            if (kept_q.size() == 0 || issued == 0) begin
              $error("gna_top: write-back beat on W that the client never handed over");
            end else begin
              logic [WrMarkWidth-1:0] mark;
              mark = kept_q.pop_front();
              issued--;
              if (mark[TileRowsMark]) rows_written++;
              if (mark[TileBitmapMark]) maps_written++;
            end
          end
          head = grants_q.pop_front();
          if (head.beats > 1) grants_q.push_front('{client: head.client, beats: head.beats - 1});
        end
      end

      // Note the write addresses granted
      if (aw_grant) begin
        grants_q.push_back('{client: aw_client, beats: int'(aw_beats_m1) + 1});
        if (aw_client == WR_BACK) issued += int'(aw_beats_m1) + 1;
      end

      // Keep the beats taken outside a stop, and drop those not yet granted at a stop
      if (back_taken && !stop && !stop_q) kept_q.push_back(back_mark);
      if (stop) begin
        while (kept_q.size() > issued) void'(kept_q.pop_back());
      end

      // Check each counted tile against the beats written so far
      if (tile_done) begin
        tiles++;
        tile_rows_written :
        assert (tiles <= rows_written)
        else
          $error(
              "gna_top: tile %0d counted with %0d tiles' last rows written", tiles, rows_written
          );
        tile_bitmaps_written :
        assert (!bitmap_en || (tiles <= maps_written))
        else
          $error(
              "gna_top: tile %0d counted with %0d tiles' last bitmaps written", tiles, maps_written
          );
      end

      issued_q <= issued;
      rows_written_q <= rows_written;
      maps_written_q <= maps_written;
      tiles_q <= tiles;
    end
  end
`endif

endmodule

bind gna_top gna_tile_count_checker u_tile_count_checker (
    .clk_i      (clk_i),
    .rst_n      (rst_n),
    .stop       (mem_ctrl.stop),
    .back_taken (mem_wr[WR_BACK].data_valid && mem_wr[WR_BACK].data_ready),
    .back_mark  (mem_wr[WR_BACK].data_mark),
    .aw_grant   (u_mem.aw_grant),
    .aw_client  (u_mem.aw_client),
    .aw_beats_m1(u_mem.wr_piece_beats_m1[u_mem.aw_client]),
    .w_transfer (m_axi_wvalid_o && m_axi_wready_i),
    .pass_start (u_comb.out_start),
    .bitmap_en  (u_comb.out_cfg.out_bitmap_en),
    .tile_done  (ctrl.comb_tile_done)
);
