// Keys in table order, from the fetch to the table

interface gna_sg_key_if;
  import gna_subgraph_pkg::*;

  logic                     valid;
  logic                     ready;
  // A row of a frontier vertex is its keys in stratum order, the last with
  // row_last set; a vertex of degree 0 sends one item without a key
  logic                     has_key;
  global_id_t               key;
  logic                     row_last;
  hop_t                     hop;
  logic              [ 7:0] weight;
  // Seed list entry at hop 0, edge position of the column index otherwise
  logic [PositionWidth-1:0] position;
  data_err_e                data_err;

  modport src(output valid, has_key, key, row_last, hop, weight, position, data_err, input ready);
  modport dst(input valid, has_key, key, row_last, hop, weight, position, data_err, output ready);

endinterface
