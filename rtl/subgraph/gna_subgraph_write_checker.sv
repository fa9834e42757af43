// Subgraph write unit checks

module gna_subgraph_write_checker
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
#(
    parameter int unsigned HoldSlack = TableLatency + 2,
    parameter int unsigned Streams   = 5
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              batch_start_i,
    input batch_config_t                     config_i,
    input logic                              hold_o,
    input logic                              idle_o,
    input logic                              result_valid,
    // Entry queues
    input logic          [      Streams-1:0] queue_push,
    input logic          [      Streams-1:0] queue_full,
    input logic                              queue_flush,
    // Write port
    input logic                              req_valid,
    input logic                              req_ready,
    input addr_t                             req_addr,
    input logic          [ReqBeatsWidth-1:0] req_beats_m1,
    input logic                              data_valid,
    input logic                              data_ready,
    input logic                              data_last,
    input logic                              rsp_valid,
    input logic                              stop,
    input logic                              stopped_q
);

  localparam int unsigned BeatOffsetWidth = $clog2(BeatBytes);
  localparam int unsigned TrackDepth = 16;
  localparam int unsigned CountWidth = 8;

  // Bursts whose data is not yet sent, and bursts not yet answered
  logic [ReqBeatsWidth-1:0] length_q      [TrackDepth];
  logic [              3:0] head_q;
  logic [              3:0] tail_q;
  logic [   CountWidth-1:0] data_due_q;
  logic [ReqBeatsWidth-1:0] beat_q;
  logic [   CountWidth-1:0] answers_due_q;
  logic                     req_take;
  logic                     data_take;
  logic                     data_end;
  logic                     in_array;

  assign req_take  = req_valid && req_ready;
  assign data_take = data_valid && data_ready;
  assign data_end  = data_take && data_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      data_due_q    <= '0;
      beat_q        <= '0;
      answers_due_q <= '0;
    end else begin
      if (req_take) begin
        length_q[tail_q] <= req_beats_m1;
        tail_q           <= tail_q + 1'b1;
      end
      if (data_end) begin
        head_q <= head_q + 1'b1;
        beat_q <= '0;
      end else if (data_take) begin
        beat_q <= beat_q + 1'b1;
      end
      data_due_q    <= data_due_q + CountWidth'(req_take) - CountWidth'(data_end);
      // A stop drops the bursts not yet issued and their responses
      if (stop || stopped_q) begin
        answers_due_q <= '0;
      end else begin
        answers_due_q <= answers_due_q + CountWidth'(req_take) - CountWidth'(rsp_valid);
      end
    end
  end

  // Request handshake
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_beats_m1
  ))
  else $error("gna_subgraph_write: request changed before it was taken");

  request_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid |-> (req_beats_m1 <= 3) && (req_addr[BeatOffsetWidth-1:0] == '0))
  else $error("gna_subgraph_write: burst longer than four beats or not beat aligned");

  request_within_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid |-> (13'(req_addr[11:0]) + 13'((32'(req_beats_m1) + 1) * BeatBytes)) <= 13'd4096)
  else $error("gna_subgraph_write: burst crosses a 4 KiB boundary");

  // Data beats follow their request, beats_m1 + 1 of them with data_last on the last
  data_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid |-> (data_due_q != '0))
  else $error("gna_subgraph_write: data beat before its request");

  data_last_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_valid && (data_due_q != '0) |-> (data_last == (beat_q == length_q[head_q])))
  else $error("gna_subgraph_write: data_last not on the burst's last beat");

  data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_valid && !data_ready |=> data_valid && $stable(
      data_last
  ))
  else $error("gna_subgraph_write: data beat withdrawn before it was taken");

  // One response per request
  response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid && !stop && !stopped_q |-> (answers_due_q != '0))
  else $error("gna_subgraph_write: response with no request outstanding");

  idle_with_nothing_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_o && !batch_start_i |-> (answers_due_q == '0) && (data_due_q == '0) && !req_valid)
  else $error("gna_subgraph_write: idle with a burst outstanding");

  // Every burst lies inside one configured array, below its capacity
  function automatic logic within_array(addr_t base, longint unsigned bytes, addr_t first,
                                        longint unsigned length);
    return (first >= base) && ((64'(first) - 64'(base)) + length <= ((bytes + 63) / 64) * 64);
  endfunction

  always_comb begin
    longint unsigned length;
    length = (longint'(req_beats_m1) + 1) * BeatBytes;
    in_array = within_array(config_i.seed_map_addr, 4 * longint'(config_i.seed_count), req_addr,
                            length) || within_array(
        config_i.vertex_list_addr, 4 * longint'(config_i.vertex_capacity), req_addr, length);
    for (int unsigned h = 1; h <= MaxHops; h++) begin
      if (h <= 32'(config_i.hops)) begin
        in_array = in_array || within_array(
          config_i.hop[h-1].row_ptr_addr,
          4 * (longint'(config_i.vertex_capacity) + 1),
          req_addr,
          length
        ) || within_array(
          config_i.hop[h-1].col_idx_addr,
          4 * longint'(config_i.hop[h-1].edge_capacity),
          req_addr,
          length
        ) || (config_i.edge_weight_en && within_array(
          config_i.hop[h-1].edge_weight_addr,
          longint'(config_i.hop[h-1].edge_capacity),
          req_addr,
          length
        ));
      end
    end
  end

  request_inside_array :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid |-> in_array)
  else $error("gna_subgraph_write: burst at %h outside every configured array", req_addr);

  // hold_o leaves room for every result still arriving. A push into a full queue
  // counts as lost even when an entry leaves in the same cycle, because the margin
  // is sized so that a queue never fills.
  no_result_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !queue_flush |-> ((queue_push & queue_full) == '0))
  else $error("gna_subgraph_write: result entry lost on a full queue");

  // Results arrive while the table is held only as the slack allows
  hold_respected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_o [* (HoldSlack + 1)] |-> !result_valid)
  else $error("gna_subgraph_write: results kept arriving while held");

endmodule

bind gna_subgraph_write gna_subgraph_write_checker #(
    .HoldSlack(HoldSlack)
) u_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .batch_start_i(batch_start_i),
    .config_i     (config_i),
    .hold_o       (hold_o),
    .idle_o       (idle_o),
    .result_valid (result.valid),
    .queue_push   (push),
    .queue_full   (unused_queue_full),
    .queue_flush  (batch_start_i || halt || halted_q),
    .req_valid    (wr.req_valid),
    .req_ready    (wr.req_ready),
    .req_addr     (wr.req_addr),
    .req_beats_m1 (wr.req_beats_m1),
    .data_valid   (wr.data_valid),
    .data_ready   (wr.data_ready),
    .data_last    (wr.data_last),
    .rsp_valid    (wr.rsp_valid),
    .stop         (stop_i),
    .stopped_q    (stopped_q)
);
