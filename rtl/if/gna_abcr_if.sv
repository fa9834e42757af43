// Tile handover and block reads between gna_abc and gna_comb

interface gna_abcr_if;
  import gna_pkg::*;

  // Full tiles in tile order
  logic                      tile_valid;
  logic                      tile_ready;
  logic                      tile_bank;
  vertex_t                   tile_first;
  logic      [TileWidth-1:0] tile_vertices;

  // Reads of the draining bank, data two cycles after the request
  logic                      rd_valid;
  abc_addr_t                 rd_addr;
  beat_t                     rd_data;

  // Last read of the draining bank done
  logic                      release_valid;

  modport abc(
      output tile_valid, tile_bank, tile_first, tile_vertices,
      input tile_ready,
      input rd_valid, rd_addr,
      output rd_data,
      input release_valid
  );

  modport comb(
      input tile_valid, tile_bank, tile_first, tile_vertices,
      output tile_ready,
      output rd_valid, rd_addr,
      input rd_data,
      output release_valid
  );

endinterface
