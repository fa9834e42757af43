// Work units and split-segment control between gna_sched and gna_simd

interface gna_work_if;
  import gna_pkg::*;

  // Work unit opened in a core accumulator slot
  logic                                             open_valid;
  logic                                             open_ready;
  logic      [     CoreWidth-1:0]                   open_core;
  logic      [  AccSlotWidth-1:0]                   open_slot;
  logic      [ ExpBeatsWidth-1:0]                   open_beats;
  logic      [               2:0]                   open_blocks;
  logic      [  SegmentWidth-1:0]                   open_segment;
  logic      [               3:0]                   open_zero;
  logic      [   DegreeWidth-1:0]                   open_degree;
  logic                                             open_split;
  logic      [SplitSlotWidth-1:0]                   open_split_slot;
  logic                                             open_abc_bank;
  abc_addr_t                                        open_abc_addr;

  // Accumulator slot released, per core
  logic      [      NumCores-1:0]                   free_valid;
  logic      [      NumCores-1:0][AccSlotWidth-1:0] free_slot;

  // Chunk merged into the split slot buffer
  logic                                             retire_valid;
  logic      [SplitSlotWidth-1:0]                   retire_slot;

  // Every planned chunk of the split slot has retired
  logic                                             final_valid;
  logic                                             final_ready;
  logic      [SplitSlotWidth-1:0]                   final_slot;

  modport sched(
      output open_valid, open_core, open_slot, open_beats, open_blocks, open_segment,
      output open_zero, open_degree, open_split, open_split_slot, open_abc_bank, open_abc_addr,
      input open_ready,
      input free_valid, free_slot,
      input retire_valid, retire_slot,
      output final_valid, final_slot,
      input final_ready
  );

  modport simd(
      input open_valid, open_core, open_slot, open_beats, open_blocks, open_segment,
      input open_zero, open_degree, open_split, open_split_slot, open_abc_bank, open_abc_addr,
      output open_ready,
      output free_valid, free_slot,
      output retire_valid, retire_slot,
      input final_valid, final_slot,
      output final_ready
  );

endinterface
