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

  // Ports only; the table logic follows
  assign sweep_o = 1'b0;
  assign epoch_o = '0;
  assign local_count_o = '0;
  assign lookup_o = 1'b0;
  assign stash_insert_o = 1'b0;
  assign key.ready = 1'b0;
  assign result.valid = 1'b0;
  assign result.has_key = 1'b0;
  assign result.key = '0;
  assign result.local_id = '0;
  assign result.fresh = 1'b0;
  assign result.status = LookupOk;
  assign result.row_last = 1'b0;
  assign result.hop = '0;
  assign result.weight = '0;
  assign result.position = '0;
  assign vlist.req_ready = 1'b0;
  assign vlist.rsp_valid = 1'b0;
  assign vlist.rsp_key = '0;

endmodule
