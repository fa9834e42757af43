// Frontier items, from the walk to the fetch

interface gna_sg_front_if;
  import gna_subgraph_pkg::*;

  logic                     valid;
  logic                     ready;
  hop_t                     hop;
  // Hop 0: the seed list word; later hops: the frontier vertex's global ID
  logic              [31:0] vertex;
  // Hop 0: seed list index; later hops: frontier index
  logic [PositionWidth-1:0] position;
  // Later hops: RP[v] and RP[v + 1]
  logic              [31:0] rp_lo;
  logic              [31:0] rp_hi;

  modport src(output valid, hop, vertex, position, rp_lo, rp_hi, input ready);
  modport dst(input valid, hop, vertex, position, rp_lo, rp_hi, output ready);

endinterface
