// Vertex list reads of the walk

interface gna_sg_vlist_if;
  import gna_subgraph_pkg::*;

  // The data of an accepted read is valid in the second cycle after it
  logic       req_valid;
  logic       req_ready;
  local_id_t  req_local_id;
  logic       rsp_valid;
  global_id_t rsp_key;

  modport src(output req_valid, req_local_id, input req_ready, rsp_valid, rsp_key);
  modport dst(input req_valid, req_local_id, output req_ready, rsp_valid, rsp_key);

endinterface
