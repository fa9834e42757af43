// Subgraph engine global-to-local table

module gna_subgraph_table
  import gna_subgraph_pkg::*;
#(
    parameter int unsigned TableBuckets = Buckets,        // per sub-table, power of two
    parameter int unsigned TableEntries = BucketEntries,  // per bucket
    parameter int unsigned TableStash   = StashEntries,
    parameter int unsigned ListDepth    = MaxVertices     // vertex list entries
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // One cycle: next epoch, stash and local IDs cleared
    input  logic               batch_start_i,
    // Vertex capacity C of the batch, held while it runs
    input  vertex_count_t      capacity_i,
    // One cycle: the status record's write response
    input  logic               batch_end_i,
    // The batch stopped: drop items in flight
    input  logic               stop_i,
    // The write unit is short of space
    input  logic               hold_i,
    output logic               sweep_o,
    // Epoch of the current batch
    output epoch_t             epoch_o,
    // Local IDs assigned in the batch
    output vertex_count_t      local_count_o,
    // One cycle per lookup made
    output logic               lookup_o,
    // One cycle per key inserted into the stash
    output logic               stash_insert_o,
           gna_sg_key_if.dst   key,
           gna_sg_local_if.src result,
           gna_sg_vlist_if.dst vlist
);

  // The result of a key accepted in cycle t is presented in cycle t + TableLatency
  // (hash, read, data, compare, output). local_count_o counts the fresh results
  // presented before the current cycle, so a fresh result's ID equals it.
  localparam int unsigned TableBucketWidth = $clog2(TableBuckets);
  localparam int unsigned WordWidth = TableEntries * EntryWidth;
  localparam int unsigned ListAddrWidth = $clog2(ListDepth);
  localparam epoch_t LastEpoch = '1;

  typedef logic [TableBucketWidth-1:0] table_bucket_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [TableEntries-1:0] entry_mask_t;

  // Item fields carried from the key to the result
  typedef struct packed {
    logic                     has_key;
    global_id_t               key;
    logic                     row_last;
    hop_t                     hop;
    logic [7:0]               weight;
    logic [PositionWidth-1:0] position;
    data_err_e                data_err;
  } item_t;

  // Batch control
  logic                               accept;
  logic                               kill;
  logic                               stopped_q;
  logic                               failed_q;
  epoch_t                             epoch_q;
  logic                               sweep_q;
  logic                               sweep_due_q;
  table_bucket_t                      sweep_bucket_q;
  vertex_count_t                      capacity_q;
  vertex_count_t                      next_id_q;
  vertex_count_t                      count_q;

  // Hash stage
  logic                               hash_valid_q;
  item_t                              hash_item_q;
  global_id_t                         hash_product       [SubTables];

  // Read stage
  logic                               read_valid_q;
  item_t                              read_item_q;
  table_bucket_t                      read_bucket_q      [SubTables];
  tag_t                               read_tag_q         [SubTables];

  // Data stage
  logic                               data_valid_q;
  item_t                              data_item_q;
  table_bucket_t                      data_bucket_q      [SubTables];
  tag_t                               data_tag_q         [SubTables];
  logic                               data_near_out_q    [SubTables];
  logic                               data_near_last_q   [SubTables];
  word_t                              ram_rdata          [SubTables];
  word_t                              data_word          [SubTables];
  entry_t                             data_entry         [SubTables] [TableEntries];

  // Compare stage
  logic                               match_valid_q;
  item_t                              match_item_q;
  table_bucket_t                      match_bucket_q     [SubTables];
  tag_t                               match_tag_q        [SubTables];
  word_t                              match_word_q       [SubTables];
  entry_mask_t                        match_in_use_q     [SubTables];
  entry_mask_t                        match_hit_q        [SubTables];
  entry_t                             match_entry        [SubTables] [TableEntries];
  logic                               match_near_bucket_q[SubTables];
  logic                               match_near_key_q;
  logic                               match_lookup;
  logic                               near_insert        [SubTables];
  entry_mask_t                        in_use             [SubTables];
  entry_mask_t                        free_slot          [SubTables];
  logic                               full               [SubTables];
  logic                               prefer_second;
  logic                               near_hit;
  logic                               stash_hit;
  local_id_t                          stash_local_id;
  logic                               stash_full;
  logic           [   TableStash-1:0] stash_next_slot;
  logic                               bucket_hit;
  local_id_t                          hit_local_id;
  logic                               at_capacity;
  logic                               hit;
  logic                               insert_bucket;
  logic                               insert_stash;
  logic                               fresh;
  lookup_status_e                     status;

  // Output stage
  logic                               out_valid_q;
  item_t                              out_item_q;
  table_bucket_t                      out_bucket_q       [SubTables];
  tag_t                               out_tag_q          [SubTables];
  word_t                              out_word_q         [SubTables];
  logic                               out_insert_q       [SubTables];
  entry_mask_t                        out_slot_q;
  logic                               out_stash_q;
  logic           [   TableStash-1:0] out_stash_slot_q;
  local_id_t                          out_local_id_q;
  logic                               out_fresh_q;
  lookup_status_e                     out_status_q;
  word_t                              out_new_word       [SubTables];
  logic                               insert_write       [SubTables];

  // Table RAM ports and the last write
  logic                               table_we           [SubTables];
  table_bucket_t                      table_waddr        [SubTables];
  word_t                              table_wdata        [SubTables];
  logic                               table_re           [SubTables];
  logic                               last_write_q       [SubTables];
  word_t                              last_word_q        [SubTables];

  // Vertex list
  logic                               list_write;
  logic                               list_read;
  logic           [ListAddrWidth-1:0] list_addr;
  global_id_t                         list_rdata;
  logic                               list_read_q;
  logic                               list_rsp_q;
  global_id_t                         list_key_q;

  // Accept keys outside a sweep, a hold and a stop. A batch start drops every
  // item in flight but keeps one accepted in its own cycle, which belongs to
  // the new batch. A stop drops the items whose results would appear after its
  // cycle. Keys must come only after the first batch start, because swept
  // entries carry epoch 0, and batch_end_i only after the batch's last result,
  // because the sweep that it may start takes the write port.
  // Keep stop_i off the ready and the lookup count, since it arrives late from
  // the command unit. A key taken in the first cycle of a stop is counted but
  // never enters the hash stage.
  assign key.ready = !sweep_q && !hold_i && !stopped_q;
  assign accept = key.valid && key.ready;
  assign kill = stop_i || batch_start_i;
  assign lookup_o = accept && key.has_key;

  // Track the batch
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
      epoch_q <= '0;
      sweep_due_q <= 1'b0;
    end else begin
      if (stop_i) begin
        stopped_q <= 1'b1;
      end else if (batch_start_i) begin
        stopped_q <= 1'b0;
      end

      if (batch_start_i) begin
        epoch_q <= (epoch_q == LastEpoch) ? epoch_t'(1) : epoch_q + epoch_t'(1);
        sweep_due_q <= (epoch_q == LastEpoch - epoch_t'(1));
      end else if (batch_end_i && sweep_due_q) begin
        sweep_due_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    capacity_q <= capacity_i;
  end

  // Sweep every bucket after reset and after the batch of the last epoch
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_bucket_q <= '0;
    end else if (sweep_q) begin
      sweep_bucket_q <= sweep_bucket_q + table_bucket_t'(1);
      if (sweep_bucket_q == table_bucket_t'(TableBuckets - 1)) begin
        sweep_q <= 1'b0;
      end
    end else if (batch_end_i && sweep_due_q) begin
      sweep_q <= 1'b1;
    end
  end

  assign sweep_o = sweep_q;
  assign epoch_o = epoch_q;

  // Hash stage: both bucket products
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hash_valid_q <= 1'b0;
    end else begin
      hash_valid_q <= accept && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    hash_item_q <= item_t'{
        has_key: key.has_key,
        key: key.key,
        row_last: key.row_last,
        hop: key.hop,
        weight: key.weight,
        position: key.position,
        data_err: key.data_err
    };
  end

  assign hash_product[0] = hash_item_q.key * HashMultiplier0;
  assign hash_product[1] = hash_item_q.key * HashMultiplier1;

  // Read stage: address both sub-tables
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= hash_valid_q && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    read_item_q <= hash_item_q;
    for (int unsigned t = 0; t < SubTables; t++) begin
      read_bucket_q[t] <= hash_product[t][GlobalIdWidth-1-:TableBucketWidth];
      read_tag_q[t] <= hash_product[t][TagWidth-1:0];
    end
  end

  // Skip the read of a word written in the same cycle, because the RAM returns
  // no data for it. The last-write register supplies that word in the next
  // cycle.
  for (genvar t = 0; t < SubTables; t++) begin : g_read
    assign table_re[t] = read_valid_q && read_item_q.has_key
        && !(table_we[t] && (table_waddr[t] == read_bucket_q[t]));
  end

  // Data stage: merge the RAM word with the two writes made since its read
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= read_valid_q && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    data_item_q <= read_item_q;
    for (int unsigned t = 0; t < SubTables; t++) begin
      data_bucket_q[t] <= read_bucket_q[t];
      data_tag_q[t] <= read_tag_q[t];
      data_near_out_q[t] <= (read_bucket_q[t] == match_bucket_q[t]);
      data_near_last_q[t] <= (read_bucket_q[t] == out_bucket_q[t]);
    end
  end

  for (genvar t = 0; t < SubTables; t++) begin : g_data
    always_comb begin
      if (data_near_out_q[t] && insert_write[t]) begin
        data_word[t] = out_new_word[t];
      end else if (data_near_last_q[t] && last_write_q[t]) begin
        data_word[t] = last_word_q[t];
      end else begin
        data_word[t] = ram_rdata[t];
      end
    end

    for (genvar e = 0; e < TableEntries; e++) begin : g_entry
      assign data_entry[t][e]  = data_word[t][e*EntryWidth+:EntryWidth];
      assign match_entry[t][e] = match_word_q[t][e*EntryWidth+:EntryWidth];
    end
  end

  // Compare the entries' epochs and tags a stage early
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      match_valid_q <= 1'b0;
    end else begin
      match_valid_q <= data_valid_q && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    match_item_q <= data_item_q;
    match_near_key_q <= (data_item_q.key == match_item_q.key);
    for (int unsigned t = 0; t < SubTables; t++) begin
      match_bucket_q[t] <= data_bucket_q[t];
      match_tag_q[t] <= data_tag_q[t];
      match_word_q[t] <= data_word[t];
      match_near_bucket_q[t] <= (data_bucket_q[t] == match_bucket_q[t]);
      for (int unsigned e = 0; e < TableEntries; e++) begin
        match_in_use_q[t][e] <= (data_entry[t][e].epoch == epoch_q);
        match_hit_q[t][e] <= (data_entry[t][e].epoch == epoch_q)
            && (data_entry[t][e].tag == data_tag_q[t]);
      end
    end
  end

  // Compare stage. The lookup in the output stage is the one just before this
  // one, and its insert is not yet in the merged word: add its entry to the
  // bucket count and its key to the hits.
  for (genvar t = 0; t < SubTables; t++) begin : g_count
    assign near_insert[t] = match_near_bucket_q[t] && insert_write[t];
    assign in_use[t] = match_in_use_q[t] | (near_insert[t] ? out_slot_q : '0);
    assign free_slot[t] = ~in_use[t] & {in_use[t][TableEntries-2:0], 1'b1};
    assign full[t] = &in_use[t];
  end

  // Entries in use fill a bucket from entry 0, so the second bucket holds fewer
  // exactly when the first has an entry in use that the second has not
  assign prefer_second = |(in_use[0] & ~in_use[1]);
  assign near_hit = match_near_key_q && out_valid_q && out_fresh_q;
  assign bucket_hit = |match_hit_q[0] || |match_hit_q[1];

  // Pick the local ID of the one entry that holds the key
  always_comb begin
    hit_local_id = stash_local_id | (near_hit ? out_local_id_q : '0);
    for (int unsigned t = 0; t < SubTables; t++) begin
      for (int unsigned e = 0; e < TableEntries; e++) begin
        hit_local_id |= match_hit_q[t][e] ? match_entry[t][e].local_id : '0;
      end
    end
  end

  gna_subgraph_stash #(
      .Entries(TableStash)
  ) u_stash (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (batch_start_i),
      .search_key_i    (match_item_q.key),
      .hit_o           (stash_hit),
      .hit_local_id_o  (stash_local_id),
      .full_o          (stash_full),
      .next_slot_o     (stash_next_slot),
      .reserve_i       (insert_stash),
      .write_i         (out_valid_q && out_stash_q),
      .write_slot_i    (out_stash_slot_q),
      .write_key_i     (out_item_q.key),
      .write_local_id_i(out_local_id_q)
  );

  // Decide hit, insert or error in the order of the lookup rules
  assign match_lookup = match_valid_q && match_item_q.has_key && !failed_q;
  assign hit = bucket_hit || stash_hit || near_hit;
  assign at_capacity = (next_id_q == capacity_q);
  assign insert_bucket = match_lookup && !hit && !at_capacity && !(full[0] && full[1]);
  assign insert_stash = match_lookup && !hit && !at_capacity && full[0] && full[1] && !stash_full;
  assign fresh = insert_bucket || insert_stash;

  always_comb begin
    status = LookupOk;
    if (match_lookup && !hit) begin
      if (at_capacity) begin
        status = LookupVertexCapacity;
      end else if (full[0] && full[1] && stash_full) begin
        status = LookupOverflow;
      end
    end
  end

  // Count local IDs and stop inserting after the first error
  always_ff @(posedge clk_i) begin
    if (!rst_ni || batch_start_i) begin
      next_id_q <= '0;
      failed_q  <= 1'b0;
    end else begin
      if (fresh) begin
        next_id_q <= next_id_q + vertex_count_t'(1);
      end
      if (match_valid_q && (status != LookupOk)) begin
        failed_q <= 1'b1;
      end
    end
  end

  // Output stage: present the result and write the bucket, the stash entry and
  // the vertex list
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= match_valid_q && !failed_q && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    out_item_q <= match_item_q;
    if (fresh) begin
      out_local_id_q <= local_id_t'(next_id_q);
    end else if (match_lookup && hit) begin
      out_local_id_q <= hit_local_id;
    end else begin
      out_local_id_q <= '0;
    end
    out_fresh_q <= fresh;
    out_status_q <= status;
    out_slot_q <= prefer_second ? free_slot[1] : free_slot[0];
    out_stash_q <= insert_stash;
    out_stash_slot_q <= stash_next_slot;
    for (int unsigned t = 0; t < SubTables; t++) begin
      out_bucket_q[t] <= match_bucket_q[t];
      out_tag_q[t] <= match_tag_q[t];
      out_word_q[t] <= near_insert[t] ? out_new_word[t] : match_word_q[t];
    end
    out_insert_q[0] <= insert_bucket && !prefer_second;
    out_insert_q[1] <= insert_bucket && prefer_second;
  end

  // Rewrite the whole bucket with the new entry in its free slot
  for (genvar t = 0; t < SubTables; t++) begin : g_write
    for (genvar e = 0; e < TableEntries; e++) begin : g_entry
      assign out_new_word[t][e*EntryWidth+:EntryWidth] = out_slot_q[e] ? EntryWidth'(entry_t
'{epoch: epoch_q, local_id: out_local_id_q, tag: out_tag_q[t]}
          ) : out_word_q[t][e*EntryWidth+:EntryWidth];
    end

    assign insert_write[t] = out_valid_q && out_insert_q[t];

    // The sweep owns the write port while it runs; no lookup is in flight then
    assign table_we[t] = sweep_q || insert_write[t];
    assign table_waddr[t] = sweep_q ? sweep_bucket_q : out_bucket_q[t];
    assign table_wdata[t] = sweep_q ? '0 : out_new_word[t];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        last_write_q[t] <= 1'b0;
      end else begin
        last_write_q[t] <= insert_write[t];
      end
    end

    always_ff @(posedge clk_i) begin
      last_word_q[t] <= out_new_word[t];
    end

    gna_ram_1r1w #(
        .Depth       (TableBuckets),
        .Width       (WordWidth),
        .SameWordRead(1'b0),
        .HoldRead    (1'b0)
    ) u_bucket_ram (
        .clk_i  (clk_i),
        .we_i   (table_we[t]),
        .waddr_i(table_waddr[t]),
        .wdata_i(table_wdata[t]),
        .re_i   (table_re[t]),
        .raddr_i(read_bucket_q[t]),
        .rdata_o(ram_rdata[t])
    );
  end

  assign result.valid = out_valid_q;
  assign result.has_key = out_item_q.has_key;
  assign result.key = out_item_q.key;
  assign result.local_id = out_local_id_q;
  assign result.fresh = out_fresh_q;
  assign result.status = out_status_q;
  assign result.row_last = out_item_q.row_last;
  assign result.hop = out_item_q.hop;
  assign result.weight = out_item_q.weight;
  assign result.position = out_item_q.position;
  assign result.data_err = out_item_q.data_err;
  assign stash_insert_o = out_valid_q && out_stash_q;

  // Count the fresh results presented before this cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni || batch_start_i) begin
      count_q <= '0;
    end else if (out_valid_q && out_fresh_q) begin
      count_q <= count_q + vertex_count_t'(1);
    end
  end

  assign local_count_o = count_q;

  // Vertex list on a one-port RAM. A list write takes the port and refuses
  // the read request of its cycle.
  assign list_write = out_valid_q && out_fresh_q;
  assign vlist.req_ready = !list_write;
  assign list_read = vlist.req_valid && !list_write;
  assign list_addr = list_write ? ListAddrWidth'(out_local_id_q)
      : ListAddrWidth'(vlist.req_local_id);

  gna_ram_1rw #(
      .Depth(ListDepth),
      .Width(GlobalIdWidth)
  ) u_list_ram (
      .clk_i  (clk_i),
      .en_i   (list_write || list_read),
      .we_i   (list_write),
      .addr_i (list_addr),
      .wdata_i(out_item_q.key),
      .rdata_o(list_rdata)
  );

  // Register the read word, so the data of a request comes two cycles later
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      list_read_q <= 1'b0;
      list_rsp_q  <= 1'b0;
    end else begin
      list_read_q <= list_read;
      list_rsp_q  <= list_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_read_q) begin
      list_key_q <= list_rdata;
    end
  end

  assign vlist.rsp_valid = list_rsp_q;
  assign vlist.rsp_key   = list_key_q;

endmodule
