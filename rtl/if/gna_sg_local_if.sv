// Lookup results in table order, from the table to the write unit

interface gna_sg_local_if;
  import gna_subgraph_pkg::*;

  // No ready: the write unit holds the table's input while it is short of space
  logic                     valid;
  logic                     has_key;
  global_id_t               key;
  local_id_t                local_id;
  // The key took a new local ID, so the vertex list grows by one entry
  logic                     fresh;
  lookup_status_e           status;
  logic                     row_last;
  hop_t                     hop;
  logic              [ 7:0] weight;
  logic [PositionWidth-1:0] position;
  data_err_e                data_err;

  modport src(output valid, has_key, key, local_id, fresh, status, row_last, hop, weight, position, data_err);
  modport dst(input valid, has_key, key, local_id, fresh, status, row_last, hop, weight, position, data_err);

endinterface
