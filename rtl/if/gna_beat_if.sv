// Feature beats from gna_gather to the gna_simd cores

interface gna_beat_if;
  import gna_pkg::*;

  // One beat per core per cycle, never back-pressured
  logic [NumCores-1:0]                   valid;
  logic [NumCores-1:0][AccSlotWidth-1:0] slot;
  logic [NumCores-1:0][             1:0] block;
  logic [NumCores-1:0][   CoefWidth-1:0] coef;
  logic [NumCores-1:0][   BeatWidth-1:0] data;

  modport src(output valid, slot, block, coef, data);
  modport dst(input valid, slot, block, coef, data);

endinterface
