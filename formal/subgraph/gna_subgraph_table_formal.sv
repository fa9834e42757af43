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
  // come only after a batch start, a batch ends after its last result, and the
  // batch of the last epoch ends before the next starts
  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
    assume ((capacity_i != '0) && (capacity_i <= vertex_count_t'(ListDepth)));
    assume (!(batch_start_i && epoch_end_due_q));
    assume (!(key_valid_i && (epoch == '0)));
    assume (!(batch_end_i && ((key_valid_i && key.ready) || (accepted_q != '0))));
  end

  always_ff @(posedge clk_i) begin
    if (!first_cycle) begin
      assume (capacity_i == $past(capacity_i));
      assume (tracked_low_i == $past(tracked_low_i));
    end
  end

endmodule
