// Gather requests from gna_sched to gna_gather

interface gna_greq_if;
  import gna_pkg::*;

  logic                       valid;
  logic                       ready;
  logic    [   CoreWidth-1:0] core;
  logic    [AccSlotWidth-1:0] slot;
  vertex_t                    source;
  logic    [SegmentWidth-1:0] segment;
  logic    [             3:0] mask;
  coef_t                      coef;

  modport src(output valid, core, slot, source, segment, mask, coef, input ready);
  modport dst(input valid, core, slot, source, segment, mask, coef, output ready);

endinterface
