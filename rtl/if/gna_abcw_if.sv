// Aggregated block writes from gna_simd to gna_abc

interface gna_abcw_if;
  import gna_pkg::*;

  logic                                            valid;
  logic                                            ready;
  logic                                            bank;
  abc_addr_t                                       addr;
  // Blocks 0 to blocks-1 go to addr, addr + 1, ...
  logic      [                 2:0]                blocks;
  logic      [BlocksPerSegment-1:0][BeatWidth-1:0] data;

  modport simd(output valid, bank, addr, blocks, data, input ready);
  modport abc(input valid, bank, addr, blocks, data, output ready);

endinterface
