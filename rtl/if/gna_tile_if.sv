// Tile opening from gna_sched to gna_abc

interface gna_tile_if;
  import gna_pkg::*;

  logic                    open_valid;
  logic                    open_ready;
  vertex_t                 open_first;
  logic    [TileWidth-1:0] open_vertices;
  // Bank that takes the tile, valid with open_ready
  logic                    open_bank;

  modport sched(output open_valid, open_first, open_vertices, input open_ready, open_bank);
  modport abc(input open_valid, open_first, open_vertices, output open_ready, open_bank);

endinterface
