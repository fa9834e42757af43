// Gather unit types

package gna_gather_pkg;
  import gna_pkg::*;

  // Window geometry
  localparam int unsigned WindowBlocks = WindowBytes / BlockBytes;
  localparam int unsigned WinAddrWidth = $clog2(WindowBlocks);
  localparam int unsigned WinHalfWidth = WinAddrWidth / 2;
  localparam int unsigned WinGroups = 2 ** WinHalfWidth;
  localparam int unsigned BankLines = WindowBlocks / WindowBanks;
  localparam int unsigned LineWidth = $clog2(BankLines);
  localparam int unsigned BankWidth = $clog2(WindowBanks);
  localparam int unsigned SlotLog2Width = 3;

  // Sources are below 2^24, and the low six bits always follow from the slot index
  localparam int unsigned SourceWidth = 24;
  localparam int unsigned TagLow = 6;
  localparam int unsigned TagWidth = SourceWidth - TagLow;

  // Miss contexts, one per request with missing blocks
  localparam int unsigned NumContexts = NumReadIds;
  localparam int unsigned ContextWidth = $clog2(NumContexts);
  localparam int unsigned BlockWidth = 2;
  localparam int unsigned BeatCountWidth = 3;
  localparam int unsigned TagSpareWidth =
      ReadTagWidth - ContextWidth - BlockWidth - AccSlotWidth - CoreWidth - CoefWidth;

  // Block address in units of 64 bytes
  localparam int unsigned RowAddrWidth = AddrWidth - $clog2(BlockBytes);

  typedef logic [WinAddrWidth-1:0] win_addr_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [ContextWidth-1:0] ctx_t;
  typedef logic [RowAddrWidth-1:0] row_addr_t;

  // Read tag of a miss burst; the beat index adds to first_block
  typedef struct packed {
    logic [TagSpareWidth-1:0] spare;
    ctx_t                     ctx;
    logic [BlockWidth-1:0]    first_block;
    logic [AccSlotWidth-1:0]  slot;
    logic [CoreWidth-1:0]     core;
    coef_t                    coef;
  } miss_tag_t;

  // Request with missing blocks, waiting for its bursts
  typedef struct packed {
    ctx_t                    ctx;
    logic [CoreWidth-1:0]    core;
    logic [AccSlotWidth-1:0] slot;
    coef_t                   coef;
    logic [3:0]              blocks;
    row_addr_t               row;
  } miss_t;

  // Hit beat held for its core
  typedef struct packed {
    logic [AccSlotWidth-1:0] slot;
    logic [BlockWidth-1:0]   block;
    coef_t                   coef;
    beat_t                   data;
  } staged_t;

endpackage
