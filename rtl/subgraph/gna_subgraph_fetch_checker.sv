// Subgraph fetch checks

module gna_subgraph_fetch_checker
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
#(
    localparam int unsigned Streams = 2,
    localparam int unsigned SlotWidth = 5,
    localparam int unsigned SlotCount = 2 ** SlotWidth,
    localparam int unsigned Blocks = 48,
    localparam int unsigned BlockWidth = $clog2(Blocks),
    localparam int unsigned PendingWidth = 7,
    localparam int unsigned KeyFieldsWidth = 1 + GlobalIdWidth + 1 + HopWidth + 8 + PositionWidth + 2
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          stop,
    input logic                                          fetch_idle,
    // Keys
    input logic                                          key_valid,
    input logic                                          key_ready,
    input logic      [KeyFieldsWidth-1:0]                key_fields,
    // Reads
    input logic                                          req_valid,
    input logic                                          req_ready,
    input addr_t                                         req_addr,
    input logic      [ ReqBeatsWidth-1:0]                req_beats_m1,
    input read_tag_t                                     req_tag,
    input logic                                          rsp_valid,
    input logic      [    BlockWidth-1:0]                rsp_block,
    input logic      [BeatIndexWidth-1:0]                rsp_beat,
    input logic      [        Blocks-1:0]                blocks_free,
    // Queues
    input logic      [       Streams-1:0]                burst_valid,
    input logic      [       Streams-1:0]                burst_full,
    input logic                                          row_push,
    input logic                                          row_full,
    input logic                                          side_pop,
    input logic                                          side_empty,
    // Slots
    input logic      [       SlotWidth:0]                records,
    input logic      [  PendingWidth-1:0]                pending     [SlotCount],
    input logic      [     SlotCount-1:0]                slot_ready,
    input logic      [       Streams-1:0]                done,
    input logic      [       Streams-1:0][SlotWidth-1:0] done_slot,
    input logic                                          retire_read,
    input logic      [     SlotWidth-1:0]                retire_slot
);

  // Key handshake
  key_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      key_valid && !key_ready && !stop |=> stop || (key_valid && $stable(
      key_fields
  )))
  else $error("gna_subgraph_fetch: key item changed while not accepted");

  // Keys and requests may stay valid in the first cycle of a stop alone
  key_quiet_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop && $past(stop) |-> !key_valid)
  else $error("gna_subgraph_fetch: key item presented after the first cycle of a stop");

  // Read requests
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid && !req_ready && !stop |=> stop
      || (req_valid && $stable(
      {req_addr, req_beats_m1, req_tag}
  )))
  else $error("gna_subgraph_fetch: read request changed while not accepted");

  request_quiet_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop && $past(stop) |-> !req_valid)
  else $error("gna_subgraph_fetch: read request presented after the first cycle of a stop");

  request_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid |-> (req_addr[$clog2(
      BeatBytes
  )-1:0] == '0) && (req_beats_m1 < ReqBeatsWidth'(4)) && (req_tag[ReadTagWidth-1-:HopWidth] != '0))
  else
    $error(
        "gna_subgraph_fetch: read request of %0d beats at %h with tag %h",
        req_beats_m1 + 1,
        req_addr,
        req_tag
    );

  // Every beat lands in room reserved for its read
  response_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid |-> (rsp_block < BlockWidth'(Blocks)) && !blocks_free[rsp_block] && (rsp_beat < 4))
  else
    $error("gna_subgraph_fetch: beat %0d of block %0d has no room reserved", rsp_beat, rsp_block);

  // Queues are never written when full
  burst_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (burst_valid & burst_full) == '0)
  else $error("gna_subgraph_fetch: burst queue written when full");

  row_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_push |-> !row_full)
  else $error("gna_subgraph_fetch: row queue written when full");

  head_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_pop |-> !side_empty)
  else $error("gna_subgraph_fetch: sampler head taken with no frontier item beside it");

  // Slots
  records_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) records <= (SlotWidth + 1)'(SlotCount))
  else $error("gna_subgraph_fetch: %0d records in flight", records);

  for (genvar s = 0; s < Streams; s++) begin : g_stream
    pending_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni || stop)
        done[s] |-> pending[done_slot[s]] != '0)
    else $error("gna_subgraph_fetch: slot %0d finished a burst it did not count", done_slot[s]);
  end

  // A record is read out only when every burst of it is extracted and none failed
  retire_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_read |-> slot_ready[retire_slot])
  else $error("gna_subgraph_fetch: slot %0d read out before it was complete", retire_slot);

  // Idle means nothing outstanding and nothing offered
  idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_idle |-> (blocks_free == '1) && !key_valid && !req_valid && (records == '0))
  else $error("gna_subgraph_fetch: idle with work left");

endmodule

bind gna_subgraph_fetch gna_subgraph_fetch_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .stop(ctrl.stop),
    .fetch_idle(ctrl.fetch_idle),
    .key_valid(key.valid),
    .key_ready(key.ready),
    .key_fields({
      key.has_key, key.key, key.row_last, key.hop, key.weight, key.position, key.data_err
    }),
    .req_valid(rd.req_valid),
    .req_ready(rd.req_ready),
    .req_addr(rd.req_addr),
    .req_beats_m1(rd.req_beats_m1),
    .req_tag(rd.req_tag),
    .rsp_valid(rd.rsp_valid),
    .rsp_block(rd.rsp_tag[BlockWidth-1:0]),
    .rsp_beat(rd.rsp_beat),
    .blocks_free(u_issue.free_q),
    .burst_valid(burst_valid),
    .burst_full(burst_full),
    .row_push(row_push),
    .row_full(row_full),
    .side_pop(side_pop),
    .side_empty(side_empty),
    .records(records_q),
    .pending(pending_q),
    .slot_ready(slot_ready),
    .done(done),
    .done_slot(done_slot),
    .retire_read(read),
    .retire_slot(read_addr[RecordAddrWidth-1-:SlotWidth])
);
