// Subgraph table proof harness

module gna_subgraph_table_formal
  import gna_subgraph_pkg::*;
#(
    parameter int unsigned KeyBits = 4
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              batch_start_i,
    input vertex_count_t                     capacity_i,
    input logic                              batch_end_i,
    input logic                              stop_i,
    input logic                              hold_i,
    input logic                              key_valid_i,
    input logic                              key_has_key_i,
    input logic          [      KeyBits-1:0] key_low_i,
    input logic                              row_last_i,
    input logic          [PositionWidth-1:0] position_i,
    input data_err_e                         data_err_i,
    input logic                              list_req_valid_i,
    input local_id_t                         list_req_local_id_i,
    // The key whose local IDs the harness follows
    input logic          [      KeyBits-1:0] tracked_low_i
);

  localparam int unsigned TableBuckets = 4;
  localparam int unsigned TableEntries = 2;
  localparam int unsigned TableStash = 2;
  localparam int unsigned ListDepth = 16;
  localparam epoch_t LastEpoch = '1;
  localparam int unsigned SmallBucketWidth = $clog2(TableBuckets);
  localparam int unsigned WordWidth = TableEntries * EntryWidth;

  logic                             sweep;
  epoch_t                           epoch;
  vertex_count_t                    local_count;
  logic                             tracked_seen_q;
  local_id_t                        tracked_id_q;
  vertex_count_t                    fresh_count_q;
  logic                             epoch_end_due_q;
  logic          [TableLatency-1:0] accepted_q;
  logic                             tracked_result;
  global_id_t                       tracked_key;
  logic                             batch_open_q;

  gna_sg_key_if key ();
  gna_sg_local_if result ();
  gna_sg_vlist_if vlist ();

  // Keys below 2^14 have distinct tags, so the small table still tells every key apart
  assign key.valid = key_valid_i;
  assign key.has_key = key_has_key_i;
  assign key.key = global_id_t'(key_low_i);
  assign key.row_last = row_last_i;
  assign key.hop = '0;
  assign key.weight = '0;
  assign key.position = position_i;
  assign key.data_err = data_err_i;
  assign vlist.req_valid = list_req_valid_i;
  assign vlist.req_local_id = list_req_local_id_i;
  assign tracked_key = global_id_t'(tracked_low_i);

  gna_subgraph_table #(
      .TableBuckets(TableBuckets),
      .TableEntries(TableEntries),
      .TableStash  (TableStash),
      .ListDepth   (ListDepth)
  ) u_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .batch_start_i (batch_start_i),
      .capacity_i    (capacity_i),
      .batch_end_i   (batch_end_i),
      .stop_i        (stop_i),
      .hold_i        (hold_i),
      .sweep_o       (sweep),
      .epoch_o       (epoch),
      .local_count_o (local_count),
      .lookup_o      (),
      .stash_insert_o(),
      .key           (key),
      .result        (result),
      .vlist         (vlist)
  );

  // Follow the first local ID of the tracked key and count fresh results
  assign tracked_result = result.valid && result.has_key && (result.key == tracked_key)
      && (result.status == LookupOk);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || batch_start_i) begin
      tracked_seen_q <= 1'b0;
      tracked_id_q   <= '0;
      fresh_count_q  <= '0;
    end else begin
      if (tracked_result && !tracked_seen_q) begin
        tracked_seen_q <= 1'b1;
        tracked_id_q   <= result.local_id;
      end
      if (result.valid && result.fresh) begin
        fresh_count_q <= fresh_count_q + vertex_count_t'(1);
      end
    end
  end

  // No key holds two local IDs, and a key's first result is its fresh ID
  always_comb begin
    if (rst_ni && tracked_result) begin
      if (tracked_seen_q) begin
        one_id_per_key : assert (!result.fresh && (result.local_id == tracked_id_q));
      end else begin
        first_arrival_fresh : assert (result.fresh);
      end
    end
  end

  // Local IDs are dense
  always_comb begin
    if (rst_ni && result.valid && result.fresh) begin
      dense_ids : assert (vertex_count_t'(result.local_id) == fresh_count_q);
    end
    if (rst_ni) begin
      local_count_matches : assert (local_count == fresh_count_q);
    end
  end

  // Track the batch of the last epoch until its end, which starts the sweep
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      epoch_end_due_q <= 1'b0;
    end else if (batch_start_i) begin
      epoch_end_due_q <= (epoch == LastEpoch - epoch_t'(1));
    end else if (batch_end_i) begin
      epoch_end_due_q <= 1'b0;
    end
  end

  // Follow the open batch, from its start to its end
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      batch_open_q <= 1'b0;
    end else if (batch_start_i) begin
      batch_open_q <= 1'b1;
    end else if (batch_end_i) begin
      batch_open_q <= 1'b0;
    end
  end

  // Follow the items in flight, which a batch end must not meet
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else begin
      accepted_q <= {accepted_q[TableLatency-2:0], key.valid && key.ready};
    end
  end

  // Start in reset; the harness alone relies on an initial value
  logic first_cycle = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle <= 1'b0;
  end

  // The batch's capacity fits the list and holds, the tracked key holds, keys
  // come only while a batch is open, a batch ends after its last result, and
  // the batch of the last epoch ends before the next starts
  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
    assume ((capacity_i != '0) && (capacity_i <= vertex_count_t'(ListDepth)));
    assume (!(batch_start_i && epoch_end_due_q));
    assume (!(key_valid_i && (epoch == '0)));
    assume (!(key_valid_i && !batch_open_q && !batch_start_i));
    assume (!(batch_start_i && batch_end_i));
    assume (!(batch_end_i && ((key_valid_i && key.ready) || (accepted_q != '0))));
  end

  always_ff @(posedge clk_i) begin
    if (!first_cycle) begin
      assume (capacity_i == $past(capacity_i));
      assume (tracked_low_i == $past(tracked_low_i));
    end
  end

  // Strengthening for the induction. The table's state is read through
  // hierarchical names: the bucket words, the stash, the counters and the
  // sweep. Each invariant is proved with the properties above.

  // Tracked key's buckets and tags at the small size
  global_id_t                        tracked_product[SubTables];
  logic       [SmallBucketWidth-1:0] tracked_bucket [SubTables];
  tag_t                              tracked_tag    [SubTables];

  assign tracked_product[0] = tracked_key * HashMultiplier0;
  assign tracked_product[1] = tracked_key * HashMultiplier1;

  for (genvar t = 0; t < SubTables; t++) begin : g_tracked
    assign tracked_bucket[t] = tracked_product[t][GlobalIdWidth-1-:SmallBucketWidth];
    assign tracked_tag[t] = tracked_product[t][TagWidth-1:0];
  end

  // Bucket words of both sub-tables
  logic [WordWidth-1:0] word[SubTables][TableBuckets];

  for (genvar b = 0; b < TableBuckets; b++) begin : g_word
    assign word[0][b] = u_table.g_write[0].u_bucket_ram.g_array.mem_q[b];
    assign word[1][b] = u_table.g_write[1].u_bucket_ram.g_array.mem_q[b];
  end

  // Copies of the tracked key held by the buckets and the stash, and the last one's ID
  logic      [2:0] stored;
  local_id_t       stored_id;
  logic            stage_busy;

  always_comb begin
    entry_t entry;
    stored = '0;
    stored_id = '0;
    for (int unsigned t = 0; t < SubTables; t++) begin
      for (int unsigned e = 0; e < TableEntries; e++) begin
        entry = word[t][tracked_bucket[t]][e*EntryWidth+:EntryWidth];
        if ((entry.epoch == epoch) && (entry.tag == tracked_tag[t])) begin
          stored = stored + 3'd1;
          stored_id = entry.local_id;
        end
      end
    end
    for (int unsigned s = 0; s < TableStash; s++) begin
      if (u_table.u_stash.valid_q[s] && (u_table.u_stash.key_q[s] == tracked_key)) begin
        stored = stored + 3'd1;
        stored_id = u_table.u_stash.local_id_q[s];
      end
    end
  end

  assign stage_busy = u_table.hash_valid_q || u_table.read_valid_q || u_table.data_valid_q
      || u_table.match_valid_q || u_table.out_valid_q;

  // Batch, sweep and pipeline
  always_comb begin
    if (rst_ni) begin
      due_copy : assert (epoch_end_due_q == u_table.sweep_due_q);
      closed_idle : assert (batch_open_q || !stage_busy);
      sweep_idle : assert (!sweep || !stage_busy);
      sweep_from_zero : assert (sweep || (u_table.sweep_bucket_q == '0));
      last_epoch_closed : assert (!((epoch == LastEpoch) && !u_table.sweep_due_q && batch_open_q));
      sweep_unseen : assert (!(sweep && batch_open_q && tracked_seen_q));
      sweep_stash_empty : assert (!(sweep && batch_open_q && (u_table.u_stash.reserved_q != '0)));
      capacity_copy : assert (u_table.capacity_q == capacity_i);
      capacity_bound : assert (u_table.next_id_q <= u_table.capacity_q);
    end
  end

  // Every word that the sweep has passed is clear, and outside a sweep no entry
  // is of a later epoch, entries in use fill each bucket from entry 0, and after
  // the batch of the last epoch every entry is clear
  always_comb begin
    entry_t entry;
    entry_t below;
    if (rst_ni) begin
      for (int unsigned t = 0; t < SubTables; t++) begin
        for (int unsigned b = 0; b < TableBuckets; b++) begin
          if (sweep && (b < 32'(u_table.sweep_bucket_q))) begin
            assert (word[t][b] == '0);
          end
          for (int unsigned e = 0; e < TableEntries; e++) begin
            entry = word[t][b][e*EntryWidth+:EntryWidth];
            if (!sweep) begin
              assert (entry.epoch <= epoch);
              if ((epoch == LastEpoch) && !u_table.sweep_due_q) begin
                assert (entry.epoch == '0);
              end
              if (e > 0) begin
                below = word[t][b][(e-1)*EntryWidth+:EntryWidth];
                assert (!((entry.epoch == epoch) && (below.epoch != epoch)));
              end
            end
          end
        end
      end
    end
  end

  // Stash slots are reserved in order, and a reserved slot without its entry is
  // the one that the output stage writes
  always_comb begin
    if (rst_ni) begin
      stash_valid_reserved : assert ((u_table.u_stash.valid_q & ~u_table.u_stash.reserved_q) == '0);
      for (int unsigned s = 1; s < TableStash; s++) begin
        assert (!(u_table.u_stash.reserved_q[s] && !u_table.u_stash.reserved_q[s-1]));
      end
      if (!u_table.stopped_q) begin
        stash_pending :
        assert ((u_table.u_stash.reserved_q & ~u_table.u_stash.valid_q)
            == ((u_table.out_valid_q && u_table.out_stash_q) ? u_table.out_stash_slot_q : '0));
        next_id_ahead :
        assert (u_table.next_id_q
            == (fresh_count_q + vertex_count_t'(u_table.out_valid_q && u_table.out_fresh_q)));
      end
    end
  end

  // The tracked key is held once at most, exactly when its first result has
  // been presented, and with that result's ID
  always_comb begin
    if (rst_ni && !sweep && batch_open_q) begin
      held_once : assert (stored <= 3'd1);
      held_when_seen : assert ((stored == 3'd1) == tracked_seen_q);
      if (stored == 3'd1) begin
        held_id : assert (stored_id == tracked_id_q);
      end
    end
  end

  // Reachability of the cases that the proof is about
  always_comb begin
    if (rst_ni) begin
      cover_hit : cover (tracked_result && tracked_seen_q);
      cover_forwarded_hit :
      cover (u_table.match_lookup && u_table.near_hit && (u_table.match_item_q.key == tracked_key));
      cover_stash_hit : cover (u_table.match_lookup && u_table.stash_hit);
      cover_later_batch : cover (tracked_result && (epoch == epoch_t'(2)));
    end
  end

endmodule
