// Subgraph engine registers and descriptor

package gna_subgraph_regs_pkg;

  // Register offsets
  localparam logic [11:0] SgRegId = 12'h000;
  localparam logic [11:0] SgRegCtrl = 12'h004;
  localparam logic [11:0] SgRegStatus = 12'h008;
  localparam logic [11:0] SgRegIrqStatus = 12'h00C;
  localparam logic [11:0] SgRegIrqEnable = 12'h010;
  localparam logic [11:0] SgRegRingBaseLo = 12'h014;
  localparam logic [11:0] SgRegRingBaseHi = 12'h018;
  localparam logic [11:0] SgRegRingSize = 12'h01C;
  localparam logic [11:0] SgRegRingHead = 12'h020;
  localparam logic [11:0] SgRegRingTail = 12'h024;
  localparam logic [11:0] SgRegErrCode = 12'h028;
  localparam logic [11:0] SgRegErrAddrLo = 12'h02C;
  localparam logic [11:0] SgRegErrAddrHi = 12'h030;
  localparam logic [11:0] SgRegErrIndex = 12'h034;
  localparam logic [11:0] SgRegArbShare = 12'h040;
  localparam logic [11:0] SgRegRdQuota = 12'h044;
  localparam logic [11:0] SgRegCounterBase = 12'h100;

  localparam logic [31:0] SgBlockId = 32'h474E_5301;
  localparam logic [23:0] SgArbShareReset = 24'h04_0802;
  localparam logic [6:0] SgQuotaWalkReset = 7'd16;
  localparam logic [6:0] SgQuotaFetchReset = 7'd48;

  // Performance counters, in register order from SgRegCounterBase
  typedef enum logic [4:0] {
    SG_CNT_CYCLES         = 5'd0,
    SG_CNT_SPAN_CYCLES    = 5'd1,
    SG_CNT_ID_USE         = 5'd2,
    SG_CNT_SPAN_LOOKUPS   = 5'd3,
    SG_CNT_LIMIT_USE      = 5'd4,
    SG_CNT_LOOKUPS        = 5'd5,
    SG_CNT_RD_BYTES_DESC  = 5'd6,
    SG_CNT_RD_BYTES_WALK  = 5'd7,
    SG_CNT_RD_BYTES_FETCH = 5'd8,
    SG_CNT_WR_BYTES       = 5'd9,
    SG_CNT_BATCHES        = 5'd10,
    SG_CNT_LOCAL_IDS_0    = 5'd11,
    SG_CNT_LOCAL_IDS_1    = 5'd12,
    SG_CNT_LOCAL_IDS_2    = 5'd13,
    SG_CNT_LOCAL_IDS_3    = 5'd14,
    SG_CNT_EDGES_1        = 5'd15,
    SG_CNT_EDGES_2        = 5'd16,
    SG_CNT_EDGES_3        = 5'd17,
    SG_CNT_SWEEP_CYCLES   = 5'd18,
    SG_CNT_STASH_INSERTS  = 5'd19
  } sg_counter_e;

  localparam int unsigned SgNumCounters = 20;

  // Read clients of the memory interface
  localparam int unsigned SgReaderDesc = 0;
  localparam int unsigned SgReaderWalk = 1;
  localparam int unsigned SgReaderFetch = 2;
  localparam int unsigned SgReaders = 3;

  // Error clients
  localparam logic [2:0] SgClientDesc = 3'd0;
  localparam logic [2:0] SgClientWalk = 3'd1;
  localparam logic [2:0] SgClientFetch = 3'd2;
  localparam logic [2:0] SgClientTable = 3'd3;
  localparam logic [2:0] SgClientWrite = 3'd4;
  localparam logic [2:0] SgClientStatus = 3'd5;
  localparam logic [2:0] SgClientHost = 3'd6;
  localparam logic [2:0] SgClientCmd = 3'd7;

  // Descriptor: two beats of 128 bytes, the status record in the upper half
  // of the second
  localparam int unsigned SgDescShift = 7;
  localparam int unsigned SgDescBeats = 2;
  localparam int unsigned SgDescWords = 24;
  localparam int unsigned SgStatusBeat = 1;
  localparam int unsigned SgAddrShift = 8;

  // Descriptor word indices
  localparam int unsigned SgWordControl = 0;
  localparam int unsigned SgWordSizes = 1;
  localparam int unsigned SgWordVertexCount = 2;
  localparam int unsigned SgWordSeedList = 3;
  localparam int unsigned SgWordRowPtr = 4;
  localparam int unsigned SgWordColIdx = 5;
  localparam int unsigned SgWordEdgeWeight = 6;
  localparam int unsigned SgWordSeedMap = 7;
  localparam int unsigned SgWordVertexList = 8;
  localparam int unsigned SgWordHopBase = 9;
  localparam int unsigned SgHopWords = 5;

  // Limits of a valid descriptor
  localparam logic [31:0] SgMaxVertexCount = 32'h0100_0000;
  localparam logic [19:0] SgMaxEdges = 20'd524288;

endpackage
