// Clock gate and cross-unit checks of the subgraph engine

module gna_subgraph_top_checker
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_n,
    input logic                                   start,
    input logic                                   finish,
    input hop_t                                   hops,
    input logic                                   walk_en,
    input logic                                   walk_inputs,
    input logic                                   fetch_en,
    input logic                                   fetch_inputs,
    input logic                                   table_en,
    input logic                                   table_inputs,
    input logic                                   write_en,
    input logic                                   write_inputs,
    input logic                                   mem_en,
    input logic                                   mem_inputs,
    input logic                                   cmd_en,
    input logic                                   cmd_inputs,
    input logic                                   result_valid,
    input logic                                   result_edge,
    input hop_t                                   result_hop,
    input logic                                   write_edge_error,
    input logic                                   write_error,
    input logic [$clog2(BeatBytes)-1:0]            write_error_offset,
    input logic [MaxHops-1:0][EdgeCountWidth-1:0] write_hop_edges,
    input logic                                   port_error,
    input logic                                   err_valid,
    input logic [                            3:0] err_code,
    input logic                                   abort_pending
);

  logic [MaxHops-1:0][EdgeCountWidth-1:0] edges_q;

  // No input arrives at a unit whose clock is stopped
  walk_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !walk_en |-> !walk_inputs)
  else $error("gna_subgraph_top: input to the walk while its clock is stopped");

  fetch_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !fetch_en |-> !fetch_inputs)
  else $error("gna_subgraph_top: input to the fetch while its clock is stopped");

  table_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !table_en |-> !table_inputs)
  else $error("gna_subgraph_top: input to the table while its clock is stopped");

  write_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !write_en |-> !write_inputs)
  else $error("gna_subgraph_top: input to the write unit while its clock is stopped");

  mem_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !mem_en |-> !mem_inputs)
  else $error("gna_subgraph_top: input to the memory interface while its clock is stopped");

  cmd_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !cmd_en |-> !cmd_inputs)
  else $error("gna_subgraph_top: input to the command unit while its clock is stopped");

  // The fetch marks every entry past an edge capacity, so the write unit's own
  // check never finds one
  edge_capacity_marked :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !write_edge_error)
  else $error("gna_subgraph_top: the write unit found an entry past an edge capacity");

  // Write errors name a burst's first beat
  write_error_aligned :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1)
      write_error |-> (write_error_offset == '0))
  else $error("gna_subgraph_top: write error address not on a beat");

  // An error response taken at the ports while no error is held and no abort
  // is on its way is the first error, even with an ABORT written in the same
  // cycle or later
  first_error_response :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1)
      port_error && !err_valid && !abort_pending
      |-> ##(MemErrLatency + 1) err_valid && (err_code != ErrAbort))
  else $error("gna_subgraph_top: an error response reported after a later abort");

  // Count the edges of each hop in the table's results
  always_ff @(posedge clk_i) begin
    if (rst_n !== 1'b1 || start) begin
      edges_q <= '0;
    end else if (result_valid && result_edge && (result_hop != '0)) begin
      edges_q[result_hop-1] <= edges_q[result_hop-1] + 1'b1;
    end
  end

  // Compare them with the write unit's once the last hop has ended
  for (genvar h = 0; h < MaxHops; h++) begin : g_hop
    hop_edges_written :
    assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1)
        finish && (32'(hops) > h) |-> ##[1:8] (write_hop_edges[h] == edges_q[h]))
    else $error("gna_subgraph_top: hop %0d edges written differ from the table's results", h + 1);
  end

endmodule

bind gna_subgraph_top gna_subgraph_top_checker u_top_checker (
    .clk_i           (clk_i),
    .rst_n           (rst_n),
    .start           (ctrl.start),
    .finish          (ctrl.finish),
    .hops            (ctrl.cfg.hops),
    .walk_en         (walk_en),
    .walk_inputs     (ctrl.start || ctrl.stop || mem_rd[ReaderWalk].rsp_valid || vlist.rsp_valid),
    .fetch_en        (fetch_en),
    .fetch_inputs    (ctrl.start || ctrl.stop || front.valid || mem_rd[ReaderFetch].rsp_valid),
    .table_en        (table_en),
    .table_inputs    (ctrl.start || ctrl.batch_end || key.valid || vlist.req_valid),
    .write_en        (write_en),
    .write_inputs    (ctrl.start || ctrl.finish || ctrl.stop || result.valid
                      || mem_wr[WriterOutput].rsp_valid),
    .mem_en          (mem_en),
    .mem_inputs      (mem_rd[0].req_valid || mem_rd[ReaderWalk].req_valid
                      || mem_rd[ReaderFetch].req_valid || mem_wr[WriterStatus].req_valid
                      || mem_wr[WriterStatus].data_valid || mem_wr[WriterOutput].req_valid
                      || mem_wr[WriterOutput].data_valid || m_axi_rvalid_i || m_axi_bvalid_i),
    .cmd_en          (cmd_en),
    .cmd_inputs      (psel_i || mem_rd[0].rsp_valid || mem_wr[WriterStatus].rsp_valid),
    .result_valid    (result.valid),
    .result_edge     (result.has_key && (result.status == LookupOk) && (result.data_err == DataOk)),
    .result_hop      (result.hop),
    .write_edge_error(write_edge_error),
    .write_error     (write_error),
    .write_error_offset(write_error_addr[$clog2(gna_pkg::BeatBytes)-1:0]),
    .write_hop_edges (write_hop_edges),
    .port_error      (u_mem.rd_error_now || u_mem.wr_error_now),
    .err_valid       (u_cmd.err_valid),
    .err_code        (u_cmd.err_code),
    .abort_pending   (u_cmd.abort_pending)
);
