// Subgraph walk checks

module gna_subgraph_walk_checker
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
#(
    parameter int unsigned Slots = 64
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           start,
    input logic                           stop,
    input logic                           walk_idle,
    input logic      [SeedCountWidth-1:0] seed_count,
    // Vertex list port
    input logic                           list_req_valid,
    input logic                           list_req_ready,
    input local_id_t                      list_req_local_id,
    input logic                           list_rsp_valid,
    input logic                           list_due,
    // Read port
    input logic                           req_valid,
    input logic                           req_ready,
    input addr_t                          req_addr,
    input logic      [ ReqBeatsWidth-1:0] req_beats_m1,
    input read_tag_t                      req_tag,
    input logic                           rsp_valid,
    // Frontier items
    input logic                           front_valid,
    input logic                           front_ready,
    input hop_t                           front_hop,
    input logic      [              31:0] front_vertex,
    input logic      [ PositionWidth-1:0] front_position,
    input logic      [              31:0] front_rp_lo,
    input logic      [              31:0] front_rp_hi
);

  localparam int unsigned CountWidth = 9;

  logic                     req_take;
  logic                     front_take;
  logic                     rp_take;
  logic                     rp_out;
  logic [   CountWidth-1:0] beats_due_q;
  logic [   CountWidth-1:0] rp_due_q;
  logic                     any_out_q;
  hop_t                     last_hop_q;
  logic [PositionWidth-1:0] last_position_q;

  assign req_take   = req_valid && req_ready;
  assign front_take = front_valid && front_ready;
  assign rp_take    = req_take && (req_tag[TagHopLsb+:HopWidth] != '0);
  assign rp_out     = front_take && (front_hop != '0);

  // Count read beats due, none after a stop, and row-pointer reads not yet presented
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop) begin
      beats_due_q <= '0;
    end else begin
      beats_due_q <= beats_due_q + (req_take ? CountWidth'(req_beats_m1) + 1'b1 : '0)
          - CountWidth'(rsp_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start || stop) begin
      rp_due_q <= '0;
    end else begin
      rp_due_q <= rp_due_q + CountWidth'(rp_take) - CountWidth'(rp_out);
    end
  end

  // Last item presented in the batch
  always_ff @(posedge clk_i) begin
    if (!rst_ni || start) begin
      any_out_q       <= 1'b0;
      last_hop_q      <= '0;
      last_position_q <= '0;
    end else if (front_take) begin
      any_out_q       <= 1'b1;
      last_hop_q      <= front_hop;
      last_position_q <= front_position;
    end
  end

  // Handshakes hold until taken, unless the batch stops
  list_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_req_valid && !list_req_ready && !stop ##1 !stop |->
      list_req_valid && $stable(
      list_req_local_id
  ))
  else $error("gna_subgraph_walk: vertex list request changed before it was taken");

  read_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid && !req_ready && !stop ##1 !stop |->
      req_valid && $stable(
      {req_addr, req_beats_m1, req_tag}
  ))
  else $error("gna_subgraph_walk: read request changed before it was taken");

  front_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      front_valid && !front_ready && !stop ##1 !stop |->
      front_valid && $stable(
      {front_hop, front_vertex, front_position, front_rp_lo, front_rp_hi}
  ))
  else $error("gna_subgraph_walk: frontier item changed before it was taken");

  // Requests are whole lines and at most four beats
  read_request_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid |-> (req_addr[$clog2(
      BeatBytes
  )-1:0] == '0) && (req_beats_m1 < ReqBeatsWidth'(4)))
  else $error("gna_subgraph_walk: read request not line aligned or longer than four beats");

  // Vertex list data arrives two cycles after each read taken
  list_data_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_due |-> list_rsp_valid)
  else $error("gna_subgraph_walk: vertex list data missing");

  // Nothing is requested or presented after the first cycle of a stop
  quiet_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop && $past(
      stop
  ) |-> !req_valid && !list_req_valid && !front_valid)
  else $error("gna_subgraph_walk: request or item after stop");

  // Items come in table order: the seeds, then each hop's frontier from 0
  front_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      front_take |->
      (!any_out_q && front_hop == '0 && front_position == '0) ||
      (any_out_q && front_hop == last_hop_q && front_position == last_position_q + 1'b1) ||
      (any_out_q && front_hop == last_hop_q + 1'b1 && front_position == '0))
  else
    $error("gna_subgraph_walk: item hop %0d position %0d out of order", front_hop, front_position);

  seed_items_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      front_take && front_hop == '0 |-> front_position < PositionWidth'(seed_count))
  else $error("gna_subgraph_walk: seed item past the seed list");

  // At most the buffer's slots in row-pointer reads outstanding or waiting
  row_pointer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rp_due_q <= CountWidth'(Slots))
  else $error("gna_subgraph_walk: %0d row-pointer reads outstanding or waiting", rp_due_q);

  // Idle only with no read outstanding
  idle_when_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_idle |-> (beats_due_q == '0) && !req_valid && !list_req_valid && !front_valid)
  else $error("gna_subgraph_walk: idle with %0d beats due", beats_due_q);

  no_return_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid |-> beats_due_q != '0)
  else $error("gna_subgraph_walk: read beat with none outstanding");

endmodule

bind gna_subgraph_walk gna_subgraph_walk_checker #(
    .Slots(Slots)
) u_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .start            (ctrl.start),
    .stop             (ctrl.stop),
    .walk_idle        (ctrl.walk_idle),
    .seed_count       (ctrl.cfg.seed_count),
    .list_req_valid   (vlist.req_valid),
    .list_req_ready   (vlist.req_ready),
    .list_req_local_id(vlist.req_local_id),
    .list_rsp_valid   (vlist.rsp_valid),
    .list_due         (list_valid_q[1] && live),
    .req_valid        (rd.req_valid),
    .req_ready        (rd.req_ready),
    .req_addr         (rd.req_addr),
    .req_beats_m1     (rd.req_beats_m1),
    .req_tag          (rd.req_tag),
    .rsp_valid        (rd.rsp_valid),
    .front_valid      (front.valid),
    .front_ready      (front.ready),
    .front_hop        (front.hop),
    .front_vertex     (front.vertex),
    .front_position   (front.position),
    .front_rp_lo      (front.rp_lo),
    .front_rp_hi      (front.rp_hi)
);
