// Subgraph engine shared definitions

package gna_subgraph_pkg;

  // Batch limits
  localparam int unsigned MaxVertices = 16384;
  localparam int unsigned MaxSeeds = 4096;
  localparam int unsigned MaxHops = 3;
  localparam int unsigned MaxFanout = 32;

  // Identifiers
  localparam int unsigned GlobalIdWidth = 24;
  localparam int unsigned LocalIdWidth = 14;
  localparam int unsigned VertexCountWidth = 15;
  localparam int unsigned HopWidth = 2;
  localparam int unsigned PositionWidth = 32;

  typedef logic [GlobalIdWidth-1:0] global_id_t;
  typedef logic [LocalIdWidth-1:0] local_id_t;
  typedef logic [VertexCountWidth-1:0] vertex_count_t;
  typedef logic [HopWidth-1:0] hop_t;

  // Batch configuration from the descriptor, held while the batch runs
  localparam int unsigned SeedCountWidth = 13;
  localparam int unsigned GraphCountWidth = 25;
  localparam int unsigned FanoutWidth = 6;
  localparam int unsigned EdgeCountWidth = 20;

  typedef struct packed {
    logic [31:0]                sample_seed;
    logic [FanoutWidth-1:0]     fanout;
    logic [EdgeCountWidth-1:0]  edge_capacity;
    gna_pkg::addr_t             row_ptr_addr;
    gna_pkg::addr_t             col_idx_addr;
    gna_pkg::addr_t             edge_weight_addr;
  } hop_config_t;

  typedef struct packed {
    hop_t                        hops;
    logic                        edge_weight_en;
    logic [SeedCountWidth-1:0]   seed_count;
    vertex_count_t               vertex_capacity;
    logic [GraphCountWidth-1:0]  vertex_count;
    gna_pkg::addr_t              seed_list_addr;
    gna_pkg::addr_t              row_ptr_addr;
    gna_pkg::addr_t              col_idx_addr;
    gna_pkg::addr_t              edge_weight_addr;
    gna_pkg::addr_t              seed_map_addr;
    gna_pkg::addr_t              vertex_list_addr;
    // Hop h (1 to 3) in entry h - 1
    hop_config_t [MaxHops-1:0]   hop;
  } batch_config_t;

  // Table geometry
  localparam int unsigned SubTables = 2;
  localparam int unsigned Buckets = 1024;
  localparam int unsigned BucketWidth = 10;
  localparam int unsigned BucketEntries = 16;
  localparam int unsigned StashEntries = 16;
  localparam int unsigned TagWidth = 14;
  localparam int unsigned EpochWidth = 4;
  localparam int unsigned EntryWidth = 32;
  localparam int unsigned BucketWordWidth = BucketEntries * EntryWidth;
  localparam logic [GlobalIdWidth-1:0] HashMultiplier0 = 24'h9E3779;
  localparam logic [GlobalIdWidth-1:0] HashMultiplier1 = 24'h6A09E7;

  // Cycles from a key accepted by the table to its result
  localparam int unsigned TableLatency = 5;

  typedef logic [BucketWidth-1:0] bucket_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [EpochWidth-1:0] epoch_t;

  typedef struct packed {
    epoch_t    epoch;
    local_id_t local_id;
    tag_t      tag;
  } entry_t;

  // Table outcome of one lookup
  typedef enum logic [1:0] {
    LookupOk = 2'd0,
    LookupVertexCapacity = 2'd1,
    LookupOverflow = 2'd2
  } lookup_status_e;

  // Data error carried by an item in table order
  typedef enum logic [1:0] {
    DataOk = 2'd0,
    DataRange = 2'd1,
    DataRowPtr = 2'd2,
    DataEdgeCap = 2'd3
  } data_err_e;

  // Read tags of the walk and the fetch carry their hop in the top bits, so that an error
  // response names the hop of the failing read
  localparam int unsigned TagHopLsb = gna_pkg::ReadTagWidth - HopWidth;

  // Error codes of the status record
  localparam logic [3:0] ErrNone = 4'd0;
  localparam logic [3:0] ErrReadSlverr = 4'd1;
  localparam logic [3:0] ErrReadDecerr = 4'd2;
  localparam logic [3:0] ErrWriteSlverr = 4'd3;
  localparam logic [3:0] ErrWriteDecerr = 4'd4;
  localparam logic [3:0] ErrIndexRange = 4'd5;
  localparam logic [3:0] ErrRowPointer = 4'd6;
  localparam logic [3:0] ErrDescriptor = 4'd7;
  localparam logic [3:0] ErrAbort = 4'd8;
  localparam logic [3:0] ErrVertexCapacity = 4'd9;
  localparam logic [3:0] ErrEdgeCapacity = 4'd10;
  localparam logic [3:0] ErrTableOverflow = 4'd11;

  // Bucket of a key in one sub-table
  function automatic bucket_t key_bucket(input global_id_t key, input int unsigned table_index);
    global_id_t product;
    product = key * ((table_index == 0) ? HashMultiplier0 : HashMultiplier1);
    return product[GlobalIdWidth-1-:BucketWidth];
  endfunction

  // Tag of a key in one sub-table
  function automatic tag_t key_tag(input global_id_t key, input int unsigned table_index);
    global_id_t product;
    product = key * ((table_index == 0) ? HashMultiplier0 : HashMultiplier1);
    return product[TagWidth-1:0];
  endfunction

endpackage
