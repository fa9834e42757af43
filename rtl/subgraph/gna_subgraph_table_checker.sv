// Subgraph table checks

module gna_subgraph_table_checker
  import gna_subgraph_pkg::*;
#(
    parameter  int unsigned TableBuckets     = Buckets,
    parameter  int unsigned TableEntries     = BucketEntries,
    localparam int unsigned TableBucketWidth = $clog2(TableBuckets)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  batch_start_i,
    input logic                                  batch_end_i,
    input logic                                  stop_i,
    input logic                                  hold_i,
    input logic                                  sweep_o,
    input epoch_t                                epoch_o,
    input vertex_count_t                         local_count_o,
    input logic                                  lookup_o,
    // Key and result
    input logic                                  key_valid,
    input logic                                  key_ready,
    input logic                                  key_has_key,
    input global_id_t                            key_key,
    input logic                                  key_row_last,
    input hop_t                                  key_hop,
    input logic           [                 7:0] key_weight,
    input logic           [   PositionWidth-1:0] key_position,
    input logic                                  result_valid,
    input logic                                  result_has_key,
    input global_id_t                            result_key,
    input local_id_t                             result_local_id,
    input logic                                  result_fresh,
    input lookup_status_e                        result_status,
    input logic                                  result_row_last,
    input hop_t                                  result_hop,
    input logic           [                 7:0] result_weight,
    input logic           [   PositionWidth-1:0] result_position,
    // Bucket RAM ports of both sub-tables
    input logic           [       SubTables-1:0] table_we,
    input logic           [       SubTables-1:0] table_re,
    input logic           [TableBucketWidth-1:0] table_waddr    [SubTables],
    input logic           [TableBucketWidth-1:0] table_raddr    [SubTables],
    input logic           [       SubTables-1:0] insert_write,
    // Compare stage
    input logic                                  match_valid,
    input logic                                  match_has_key,
    input logic           [    TableEntries-1:0] match_in_use   [SubTables]
);

  localparam int unsigned L = TableLatency;
  localparam epoch_t LastEpoch = '1;

  logic                  accept;
  logic                  stopped_q;
  logic                  failed_q;
  logic          [L-1:0] accepted_q;
  logic                  expect_result;
  logic                  in_reset_q;
  int unsigned           sweep_cycles_q;
  vertex_count_t         fresh_count_q;
  local_id_t             id_of_key      [global_id_t];
  logic                  second_id_q;
  logic                  hit_unknown_q;
  global_id_t            flagged_key_q;
  local_id_t             flagged_id_q;
  local_id_t             known_id_q;

  assign accept = key_valid && key_ready;

  // Track stops, failures and the items that must reach the result
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopped_q  <= 1'b0;
      failed_q   <= 1'b0;
      accepted_q <= '0;
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
      stopped_q <= stop_i || (stopped_q && !batch_start_i);
      failed_q <= !batch_start_i && (failed_q || (result_valid && (result_status != LookupOk)));
      accepted_q[0] <= accept && !stop_i;
      for (int unsigned i = 1; i < L; i++) begin
        accepted_q[i] <= accepted_q[i-1] && !stop_i && !batch_start_i;
      end
    end
  end

  assign expect_result = accepted_q[L-1] && !failed_q;

  // Ready follows the sweep, the hold and the stop from its second cycle
  ready_rule :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      key_ready == (!sweep_o && !hold_i && !stopped_q))
  else $error("gna_subgraph_table: key.ready breaks its rule");

  no_lookup_in_sweep :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) sweep_o |-> !accept)
  else $error("gna_subgraph_table: lookup accepted during a sweep");

  lookup_counted :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      lookup_o == (accept && key_has_key))
  else $error("gna_subgraph_table: lookup_o differs from the keys accepted");

  // One result per accepted item, in order, at the fixed latency
  result_at_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) result_valid == expect_result)
  else $error("gna_subgraph_table: result valid %b where %b was due", result_valid, expect_result);

  result_carries_item :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      result_valid |-> (result_has_key == $past(
      key_has_key, L
  )) && (result_row_last == $past(
      key_row_last, L
  )) && (result_hop == $past(
      key_hop, L
  )) && (result_weight == $past(
      key_weight, L
  )) && (result_position == $past(
      key_position, L
  )) && (!result_has_key || (result_key == $past(
      key_key, L
  ))))
  else
    $error("gna_subgraph_table: result fields differ from the item accepted %0d cycles before", L);

  no_key_result_plain :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      result_valid && !result_has_key |-> !result_fresh && (result_status == LookupOk))
  else $error("gna_subgraph_table: an item without a key made a lookup");

  // Look each result's key up in a map of the batch's keys and flag a second
  // ID in the next cycle. The map is a dynamic array, which the sampled values
  // of a property cannot read directly.
  always @(posedge clk_i) begin
    if (!rst_ni || batch_start_i) begin
      id_of_key.delete();
      second_id_q   <= 1'b0;
      hit_unknown_q <= 1'b0;
    end else begin
      second_id_q   <= 1'b0;
      hit_unknown_q <= 1'b0;
      if (result_valid && result_has_key && (result_status == LookupOk)) begin
        flagged_key_q <= result_key;
        flagged_id_q  <= result_local_id;
        if (id_of_key.exists(result_key)) begin
          known_id_q  <= id_of_key[result_key];
          second_id_q <= result_fresh || (result_local_id != id_of_key[result_key]);
        end else begin
          hit_unknown_q <= !result_fresh;
          id_of_key[result_key] = result_local_id;
        end
      end
    end
  end

  one_id_per_key :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !second_id_q)
  else
    $error(
        "gna_subgraph_table: key %h holds local ID %0d and %0d",
        flagged_key_q,
        known_id_q,
        flagged_id_q
    );

  first_arrival_fresh :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !hit_unknown_q)
  else
    $error(
        "gna_subgraph_table: key %h hit ID %0d without an earlier fresh result",
        flagged_key_q,
        flagged_id_q
    );

  // Count fresh results for density
  always_ff @(posedge clk_i) begin
    if (!rst_ni || batch_start_i) begin
      fresh_count_q <= '0;
    end else if (result_valid && result_fresh) begin
      fresh_count_q <= fresh_count_q + vertex_count_t'(1);
    end
  end

  dense_ids :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      result_valid && result_fresh |-> (vertex_count_t'(result_local_id) == fresh_count_q))
  else
    $error(
        "gna_subgraph_table: fresh local ID %0d where %0d was next", result_local_id, fresh_count_q
    );

  local_count_matches :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) local_count_o == fresh_count_q)
  else
    $error(
        "gna_subgraph_table: local_count_o %0d after %0d fresh results",
        local_count_o,
        fresh_count_q
    );

  // Epochs 1 to 15 in turn
  next_epoch :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      batch_start_i |=> (epoch_o == (($past(
      epoch_o
  ) == LastEpoch) ? epoch_t'(1) : $past(
      epoch_o
  ) + epoch_t'(1))))
  else $error("gna_subgraph_table: epoch %0d after a batch start", epoch_o);

  // Sweeps start after reset or after the batch of the last epoch and last
  // one cycle per bucket
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_cycles_q <= 0;
    end else if (sweep_o) begin
      sweep_cycles_q <= sweep_cycles_q + 1;
    end else begin
      sweep_cycles_q <= 0;
    end
  end

  sweep_after_reset :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) in_reset_q |-> sweep_o)
  else $error("gna_subgraph_table: no sweep in the first cycle after reset");

  sweep_start_cause :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) sweep_o && !in_reset_q && !$past(
      sweep_o
  ) |-> $past(
      batch_end_i
  ) && ($past(
      epoch_o
  ) == LastEpoch))
  else $error("gna_subgraph_table: sweep started without the end of a batch of epoch 15");

  sweep_not_longer :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      sweep_o |-> (sweep_cycles_q < TableBuckets))
  else $error("gna_subgraph_table: sweep longer than %0d cycles", TableBuckets);

  sweep_not_shorter :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      !sweep_o && (sweep_cycles_q != 0) |-> (sweep_cycles_q == TableBuckets))
  else $error("gna_subgraph_table: sweep ended after %0d cycles", sweep_cycles_q);

  // Bucket RAMs and inserts
  for (genvar t = 0; t < SubTables; t++) begin : g_table
    no_same_word_read :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
        !(table_we[t] && table_re[t] && (table_waddr[t] == table_raddr[t])))
    else $error("gna_subgraph_table: sub-table %0d reads the bucket it writes", t);

    no_insert_in_sweep :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) sweep_o |-> !insert_write[t])
    else $error("gna_subgraph_table: insert into sub-table %0d during a sweep", t);

    in_use_from_first_entry :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
        match_valid && match_has_key
        |-> ((match_in_use[t] & (match_in_use[t] + TableEntries'(1))) == '0))
    else $error("gna_subgraph_table: entries in use of sub-table %0d leave a gap", t);
  end

endmodule

bind gna_subgraph_table gna_subgraph_table_checker #(
    .TableBuckets(TableBuckets),
    .TableEntries(TableEntries)
) u_table_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .batch_start_i  (batch_start_i),
    .batch_end_i    (batch_end_i),
    .stop_i         (stop_i),
    .hold_i         (hold_i),
    .sweep_o        (sweep_o),
    .epoch_o        (epoch_o),
    .local_count_o  (local_count_o),
    .lookup_o       (lookup_o),
    .key_valid      (key.valid),
    .key_ready      (key.ready),
    .key_has_key    (key.has_key),
    .key_key        (key.key),
    .key_row_last   (key.row_last),
    .key_hop        (key.hop),
    .key_weight     (key.weight),
    .key_position   (key.position),
    .result_valid   (result.valid),
    .result_has_key (result.has_key),
    .result_key     (result.key),
    .result_local_id(result.local_id),
    .result_fresh   (result.fresh),
    .result_status  (result.status),
    .result_row_last(result.row_last),
    .result_hop     (result.hop),
    .result_weight  (result.weight),
    .result_position(result.position),
    .table_we       ({table_we[1], table_we[0]}),
    .table_re       ({table_re[1], table_re[0]}),
    .table_waddr    (table_waddr),
    .table_raddr    (read_bucket_q),
    .insert_write   ({insert_write[1], insert_write[0]}),
    .match_valid    (match_valid_q),
    .match_has_key  (match_item_q.has_key),
    .match_in_use   (in_use)
);
