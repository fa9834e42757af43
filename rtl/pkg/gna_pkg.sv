// Andalusite-GNN shared definitions

package gna_pkg;

  // Bus widths
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned BeatBytes = 64;
  localparam int unsigned BeatWidth = 8 * BeatBytes;
  localparam int unsigned AxiIdWidth = 6;
  localparam int unsigned NumReadIds = 64;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // Client request limits
  localparam int unsigned MaxReqBeats = 16;
  localparam int unsigned ReqBeatsWidth = 4;
  localparam int unsigned BeatIndexWidth = 4;
  localparam int unsigned ReadTagWidth = 32;

  // Memory interface writers and the widths of their arbitration settings
  localparam int unsigned MemWriters = 2;
  localparam int unsigned WrMarkWidth = 2;

  // Write-back beat marks. One bit sets bitmap beats apart from row beats, and
  // the other marks the last beat of a tile in its stream, so a zero mark is a
  // row beat that ends no tile.
  localparam int unsigned BitmapBeatMark = 0;
  localparam int unsigned TileLastMark = 1;
  localparam int unsigned MemShareWidth = 8;
  localparam int unsigned MemQuotaWidth = 7;

  // Feature geometry
  localparam int unsigned MaxFeatures = 4096;
  localparam int unsigned FeatureWidth = 13;
  localparam int unsigned BlockBytes = 64;
  localparam int unsigned BlocksPerSegment = 4;
  localparam int unsigned MaxBlocksPerRow = 64;
  localparam int unsigned BlockCountWidth = 7;
  localparam int unsigned MaxSegments = 16;
  localparam int unsigned SegmentWidth = 4;
  localparam int unsigned BitmapWidth = 64;

  // Aggregation engine
  localparam int unsigned NumCores = 4;
  localparam int unsigned CoreWidth = 2;
  localparam int unsigned LanesPerCore = 64;
  localparam int unsigned AccSlots = 8;
  localparam int unsigned AccSlotWidth = 3;
  localparam int unsigned SplitSlots = 16;
  localparam int unsigned SplitSlotWidth = 4;
  localparam int unsigned MaxChunks = 4;
  localparam int unsigned MaxSample = 32;
  localparam int unsigned DegreeWidth = 6;
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned AccWidth = 32;
  localparam int unsigned ExpBeatsWidth = 8;
  localparam int unsigned VertexWidth = 32;

  // Source window
  localparam int unsigned WindowBytes = 262144;
  localparam int unsigned WindowBanks = 4;

  // Aggregation buffer coordinator
  localparam int unsigned AbcBanks = 2;
  localparam int unsigned AbcBlocks = 2048;
  localparam int unsigned AbcAddrWidth = 11;
  localparam int unsigned TileWidth = 12;

  // Combination engine
  localparam int unsigned ArrayDim = 32;
  localparam int unsigned MaxOutputs = 1024;
  localparam int unsigned OutputWidth = 11;
  localparam int unsigned WeightBufBytes = 131072;
  localparam int unsigned ScaleWidth = 16;
  localparam int unsigned ShiftWidth = 6;

  // Cycles from the weight wait of the array's scheduler to the hold at the array
  localparam int unsigned ArrayHoldLevels = 3;

  // Cycles from the pass control of gna_cmd to the logic of every unit
  localparam int unsigned CtrlLatency = 2;

  // Cycles for which gna_mem holds back new addresses after an error response,
  // longer than the command unit takes to raise the stop
  localparam int unsigned MemHaltCycles = 12;

  // Cycles from an error response at the AXI ports to gna_mem's report of it
  // to the command unit, for reads and writes alike
  localparam int unsigned MemErrLatency = 3;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [BeatBytes-1:0] strb_t;
  typedef logic [VertexWidth-1:0] vertex_t;
  typedef logic [BitmapWidth-1:0] bitmap_t;
  typedef logic [ReadTagWidth-1:0] read_tag_t;
  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef logic [AbcAddrWidth-1:0] abc_addr_t;

  // Read clients of the memory interface
  typedef enum logic [1:0] {
    RD_DESC   = 2'd0,
    RD_EDGE   = 2'd1,
    RD_GATHER = 2'd2,
    RD_WEIGHT = 2'd3
  } rd_client_e;

  // Write clients of the memory interface
  typedef enum logic {
    WR_STATUS = 1'b0,
    WR_BACK   = 1'b1
  } wr_client_e;

  // Client codes of the error registers and the status record
  typedef enum logic [2:0] {
    CLIENT_DESC   = 3'd0,
    CLIENT_EDGE   = 3'd1,
    CLIENT_GATHER = 3'd2,
    CLIENT_WEIGHT = 3'd3,
    CLIENT_WRITE  = 3'd4,
    CLIENT_STATUS = 3'd5,
    CLIENT_HOST   = 3'd6,
    CLIENT_CMD    = 3'd7
  } client_e;

  // Error codes
  typedef enum logic [3:0] {
    ERR_NONE       = 4'd0,
    ERR_RD_SLVERR  = 4'd1,
    ERR_RD_DECERR  = 4'd2,
    ERR_WR_SLVERR  = 4'd3,
    ERR_WR_DECERR  = 4'd4,
    ERR_INDEX      = 4'd5,
    ERR_ROW_PTR    = 4'd6,
    ERR_DESCRIPTOR = 4'd7,
    ERR_ABORT      = 4'd8
  } err_code_e;

  // AXI response codes
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  typedef enum logic [1:0] {
    AGG_SUM  = 2'd0,
    AGG_MEAN = 2'd1,
    AGG_MAX  = 2'd2
  } agg_op_e;

  typedef enum logic [1:0] {
    PASS_MAIN      = 2'd0,
    PASS_TRANSFORM = 2'd1,
    PASS_AGGREGATE = 2'd2
  } pass_e;

  // How gna_comb treats a tile
  typedef enum logic [1:0] {
    COMB_ARRAY       = 2'd0,
    COMB_ARRAY_PLAIN = 2'd1,
    COMB_BYPASS      = 2'd2
  } comb_mode_e;

  // Configuration of one pass, broadcast by gna_cmd and held for the pass
  typedef struct packed {
    pass_e                      pass;
    agg_op_e                    agg_op;
    logic                       self_en;
    logic [7:0]                 self_factor;
    logic                       edge_weight_en;
    logic                       skip_en;
    logic                       degree_zero;
    logic                       concentrated_only;
    logic [DegreeWidth-1:0]     threshold;
    logic [DegreeWidth-1:0]     sample_limit;
    logic [31:0]                seed;
    logic [ScaleWidth-1:0]      agg_scale;
    logic [ShiftWidth-1:0]      agg_shift;
    logic                       simd_bias_en;
    logic                       simd_relu_en;
    logic [FeatureWidth-1:0]    features;
    logic [BlockCountWidth-1:0] blocks_per_row;
    logic [SegmentWidth:0]      segments_per_row;
    logic [TileWidth-1:0]       tile_vertices;
    vertex_t                    first;
    vertex_t                    count;
    vertex_t                    vertex_count;
    addr_t                      row_ptr_addr;
    addr_t                      col_idx_addr;
    addr_t                      edge_weight_addr;
    addr_t                      feat_addr;
    logic [31:0]                feat_stride;
    addr_t                      feat_bitmap_addr;
    comb_mode_e                 comb_mode;
    logic                       relu_en;
    logic [OutputWidth:0]       outputs;
    addr_t                      weight_addr;
    addr_t                      bias_addr;
    addr_t                      scale_addr;
    addr_t                      out_addr;
    logic [31:0]                out_stride;
    logic                       out_bitmap_en;
    addr_t                      out_bitmap_addr;
  } pass_cfg_t;

  // Arbitration shares and read quotas, from the registers
  typedef struct packed {
    logic [7:0] share_edge;
    logic [7:0] share_gather;
    logic [7:0] share_weight;
    logic [7:0] share_write;
    logic [6:0] quota_edge;
    logic [6:0] quota_gather;
    logic [6:0] quota_weight;
  } mem_cfg_t;

endpackage
