// Scheduler record store layout

package gna_sched_pkg;
  import gna_pkg::*;

  // Record slots, each one word per chunk in the record store
  localparam int unsigned RecSlots = 8;
  localparam int unsigned RecSlotWidth = $clog2(RecSlots);
  localparam int unsigned ChunkIndexWidth = $clog2(MaxChunks);
  localparam int unsigned RecDepth = RecSlots * MaxChunks;
  localparam int unsigned RecAddrWidth = RecSlotWidth + ChunkIndexWidth;

  // Beats and zero marks of one segment in one chunk
  typedef struct packed {
    logic [ExpBeatsWidth-1:0]    beats;
    logic [BlocksPerSegment-1:0] zero;
  } seg_count_t;

  typedef seg_count_t [MaxSegments-1:0] chunk_count_t;

  // Record header, repeated in every chunk word of the record
  typedef struct packed {
    vertex_t                vertex;
    logic [DegreeWidth-1:0] degree;
    bitmap_t                self_bitmap;
    coef_t                  self_coef;
    logic                   disperse;
    logic [2:0]             chunks;
  } rec_head_t;

  typedef struct packed {
    rec_head_t    head;
    chunk_count_t counts;
  } rec_word_t;

  localparam int unsigned CountWidth = $bits(chunk_count_t);
  localparam int unsigned RecWidth = $bits(rec_word_t);

endpackage
