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
    // Write responses
    input logic                           b_transfer,
    input logic                           b_error,
    // Tile count of the combination engine
    input logic                           pass_start,
    input logic                           bitmap_en,
    input logic                           tile_done
);

  // A tile counts only once every row burst and, with bitmaps, every bitmap
  // burst of it has an OKAY response, and never once one of them has an error
  // response. The model below follows the write-back beats from the client
  // port through W to their responses on B by itself. A beat taken in a stop or
  // in the cycle after it is dropped, and a stop drops every kept beat that no
  // write address has been granted for. Responses come in write address order.
`ifndef SYNTHESIS
  typedef struct {
    wr_client_e  client;
    int unsigned beats;
  } grant_t;

  logic [WrMarkWidth-1:0] kept_q[$];
  logic [WrMarkWidth-1:0] written_q[$];
  grant_t grants_q[$];
  grant_t owed_q[$];
  bit row_tiles_ok_q[$];
  bit map_tiles_ok_q[$];
  bit row_failed_q;
  bit map_failed_q;
  int unsigned issued_q;
  int unsigned tiles_q;
  logic stop_q;

  always_ff @(posedge clk_i) begin
    if (rst_n !== 1'b1) begin
      kept_q.delete();
      written_q.delete();
      grants_q.delete();
      owed_q.delete();
      row_tiles_ok_q.delete();
      map_tiles_ok_q.delete();
      row_failed_q <= 1'b0;
      map_failed_q <= 1'b0;
      issued_q <= 0;
      tiles_q <= 0;
      stop_q <= 1'b0;
    end else begin
      int unsigned issued;
      int unsigned tiles;
      bit row_failed;
      bit map_failed;
      grant_t head;
      issued = issued_q;
      tiles = tiles_q;
      row_failed = row_failed_q;
      map_failed = map_failed_q;
      stop_q <= stop;

      // Count the tiles of each pass from its start
      if (pass_start) begin
        row_tiles_ok_q.delete();
        map_tiles_ok_q.delete();
        row_failed = 1'b0;
        map_failed = 1'b0;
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
              written_q.push_back(kept_q.pop_front());
              issued--;
            end
          end
          head = grants_q.pop_front();
          if (head.beats > 1) grants_q.push_front('{client: head.client, beats: head.beats - 1});
        end
      end

      // Close a stream's tile at the response to its last beat, noting any failed burst
      if (b_transfer) begin
        if (owed_q.size() == 0) begin
          $error("gna_top: write response without a granted write address");
        end else begin
          head = owed_q.pop_front();
          if (head.client == WR_BACK) begin
            for (int unsigned beat = 0; beat < head.beats; beat++) begin
              logic [WrMarkWidth-1:0] mark;
              if (written_q.size() == 0) begin
                $error("gna_top: write-back response before its beats crossed W");
                break;
              end
              mark = written_q.pop_front();
              if (mark[BitmapBeatMark]) begin
                map_failed = map_failed || b_error;
                if (mark[TileLastMark]) begin
                  map_tiles_ok_q.push_back(!map_failed);
                  map_failed = 1'b0;
                end
              end else begin
                row_failed = row_failed || b_error;
                if (mark[TileLastMark]) begin
                  row_tiles_ok_q.push_back(!row_failed);
                  row_failed = 1'b0;
                end
              end
            end
          end
        end
      end

      // Note the write addresses granted
      if (aw_grant) begin
        grants_q.push_back('{client: aw_client, beats: int'(aw_beats_m1) + 1});
        owed_q.push_back('{client: aw_client, beats: int'(aw_beats_m1) + 1});
        if (aw_client == WR_BACK) issued += int'(aw_beats_m1) + 1;
      end

      // Keep the beats taken outside a stop, and drop those not yet granted at a stop
      if (back_taken && !stop && !stop_q) kept_q.push_back(back_mark);
      if (stop) begin
        while (kept_q.size() > issued) void'(kept_q.pop_back());
      end

      // Check each counted tile against the responses so far, tiles in pass order
      if (tile_done) begin
        tiles++;
        tile_rows_answered :
        assert (tiles <= row_tiles_ok_q.size())
        else
          $error(
              "gna_top: tile %0d counted with the last rows of %0d tiles answered",
              tiles,
              row_tiles_ok_q.size()
          );
        tile_bitmaps_answered :
        assert (!bitmap_en || (tiles <= map_tiles_ok_q.size()))
        else
          $error(
              "gna_top: tile %0d counted with the last bitmaps of %0d tiles answered",
              tiles,
              map_tiles_ok_q.size()
          );
        tile_rows_okay :
        assert ((tiles > row_tiles_ok_q.size()) || row_tiles_ok_q[tiles-1])
        else $error("gna_top: tile %0d counted with a row burst answered with an error", tiles);
        tile_bitmaps_okay :
        assert (!bitmap_en || (tiles > map_tiles_ok_q.size()) || map_tiles_ok_q[tiles-1])
        else $error("gna_top: tile %0d counted with a bitmap burst answered with an error", tiles);
      end

      issued_q <= issued;
      tiles_q <= tiles;
      row_failed_q <= row_failed;
      map_failed_q <= map_failed;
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
    .b_transfer (m_axi_bvalid_i && m_axi_bready_o),
    .b_error    (m_axi_bresp_i[1]),
    .pass_start (u_comb.out_start),
    .bitmap_en  (u_comb.out_cfg.out_bitmap_en),
    .tile_done  (ctrl.comb_tile_done)
);
