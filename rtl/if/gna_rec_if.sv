// Vertex records from gna_edge to gna_sched

interface gna_rec_if;
  import gna_pkg::*;

  logic                          valid;
  logic                          ready;
  // A header beat, then one beat per sampled edge
  logic                          head;
  vertex_t                       vertex;
  logic        [DegreeWidth-1:0] degree;
  logic signed [            7:0] weight;
  bitmap_t                       bitmap;
  logic                          last;

  modport src(output valid, head, vertex, degree, weight, bitmap, last, input ready);
  modport dst(input valid, head, vertex, degree, weight, bitmap, last, output ready);

endinterface
