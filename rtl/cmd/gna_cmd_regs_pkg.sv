// Register offsets and descriptor layout

package gna_cmd_regs_pkg;

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegRingBaseLo = 12'h014;
  localparam logic [11:0] RegRingBaseHi = 12'h018;
  localparam logic [11:0] RegRingSize = 12'h01C;
  localparam logic [11:0] RegRingHead = 12'h020;
  localparam logic [11:0] RegRingTail = 12'h024;
  localparam logic [11:0] RegErrCode = 12'h028;
  localparam logic [11:0] RegErrAddrLo = 12'h02C;
  localparam logic [11:0] RegErrAddrHi = 12'h030;
  localparam logic [11:0] RegErrIndex = 12'h034;
  localparam logic [11:0] RegArbShare = 12'h040;
  localparam logic [11:0] RegRdQuota = 12'h044;
  localparam logic [11:0] RegCounterBase = 12'h100;

  localparam logic [31:0] BlockId = 32'h474E_4101;
  localparam logic [31:0] ArbShareReset = 32'h0402_0802;
  localparam logic [31:0] RdQuotaReset = 32'h0010_4010;

  // Performance counters, in register order from RegCounterBase
  typedef enum logic [3:0] {
    CNT_AGG_CYCLES   = 4'd0,
    CNT_COMB_CYCLES  = 4'd1,
    CNT_LANE_BUSY    = 4'd2,
    CNT_RD_BUSY      = 4'd3,
    CNT_RD_DESC      = 4'd4,
    CNT_RD_EDGE      = 4'd5,
    CNT_RD_GATHER    = 4'd6,
    CNT_RD_WEIGHT    = 4'd7,
    CNT_WR_BYTES     = 4'd8,
    CNT_ARRAY_CYCLES = 4'd9,
    CNT_MAC_CYCLES   = 4'd10,
    CNT_WIN_HITS     = 4'd11,
    CNT_WIN_MISSES   = 4'd12,
    CNT_JOBS         = 4'd13,
    CNT_TILES        = 4'd14,
    CNT_WEIGHT_WAIT  = 4'd15
  } counter_e;

  localparam int unsigned NumCounters = 16;

  // Descriptor size and status record placement
  localparam int unsigned DescBeats = 4;
  localparam int unsigned DescKeptBeats = 3;
  localparam int unsigned StatusBeat = 3;

endpackage
