// Per-channel bias beats from gna_cmd to gna_simd

interface gna_bias_if;
  import gna_pkg::*;

  // Sixteen INT32 biases per beat, channel 16 * index + i in bits 32 * i
  logic        valid;
  logic  [5:0] index;
  beat_t       data;

  modport src(output valid, index, data);
  modport dst(input valid, index, data);

endinterface
