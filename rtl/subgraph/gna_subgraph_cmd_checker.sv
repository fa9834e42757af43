// Subgraph command unit checks

module gna_subgraph_cmd_checker
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             busy,
    input logic             epoch_taken,
    input logic             desc_invalid,
    input hop_t             hops,
    // Batch control
    input logic             start,
    input logic             stop,
    input logic             finish,
    input logic             batch_end,
    input logic      [ 2:0] hops_done,
    input logic             units_idle,
    // Results and the write unit's safety net
    input logic             result_valid,
    input hop_t             result_hop,
    input data_err_e        result_data_err,
    input logic             edge_cap_seen,
    input logic             write_edge_error,
    // Descriptor read and status write
    input logic             desc_req_valid,
    input logic             desc_req_ready,
    input addr_t            desc_req_addr,
    input addr_t            desc_addr,
    input logic             status_req_valid,
    input logic             status_req_ready,
    input addr_t            status_req_addr,
    input logic             status_data_valid,
    input logic             status_data_ready,
    input strb_t            status_strb,
    // Ring and interrupt
    input logic             head_advance,
    input logic      [15:0] head,
    input logic      [ 1:0] irq_status,
    input logic      [ 1:0] irq_enable,
    input logic             irq,
    // First error against an abort
    input logic             abort,
    input logic             mem_err_valid,
    input logic             err_valid,
    input logic             err_shown,
    input logic             mem_idle,
    input logic      [ 3:0] err_code,
    // Every counter reads zero
    input logic             clear_counters,
    input logic             counters_zero
);

  localparam strb_t StatusStrobes = {{32{1'b1}}, {32{1'b0}}};

  // Batch control pulses
  start_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |=> !start)
  else $error("gna_subgraph_cmd: start held for more than one cycle");

  start_valid_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !desc_invalid && !stop)
  else $error("gna_subgraph_cmd: start of an invalid descriptor or under a stop");

  stop_until_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(stop) |-> start)
  else $error("gna_subgraph_cmd: stop fell outside a batch start");

  finish_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |=> !finish)
  else $error("gna_subgraph_cmd: finish held for more than one cycle");

  finish_after_last_hop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish |-> epoch_taken && (hops_done == 3'(hops) + 3'd1))
  else $error("gna_subgraph_cmd: finish before every hop is done");

  batch_end_with_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) batch_end |-> epoch_taken)
  else $error("gna_subgraph_cmd: batch end of a batch that took no epoch");

  // Hop progress
  hops_from_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |=> (hops_done == '0))
  else $error("gna_subgraph_cmd: a batch starts with hops done");

  hops_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy && epoch_taken |-> (hops_done <= 3'(hops) + 3'd1))
  else $error("gna_subgraph_cmd: more hops done than the batch has");

  hops_rise_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start |=> (hops_done >= $past(
      hops_done
  )))
  else $error("gna_subgraph_cmd: hops done fell within a batch");

  result_in_current_hop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid && !stop && epoch_taken && (hops_done <= 3'(hops))
      |-> (3'(result_hop) == hops_done))
  else $error("gna_subgraph_cmd: a result of another hop than the one in progress");

  // The write unit's edge check never fires ahead of the fetch's
  edge_net_behind_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_edge_error |-> edge_cap_seen || (result_valid && (result_data_err == DataEdgeCap)))
  else $error("gna_subgraph_cmd: the write unit found an edge past capacity before the fetch");

  // Descriptor read and status write handshakes
  desc_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_req_valid && !desc_req_ready |=> desc_req_valid && $stable(
      desc_req_addr
  ))
  else $error("gna_subgraph_cmd: descriptor request dropped before it was taken");

  desc_request_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_req_valid |-> (desc_req_addr == desc_addr) && (desc_addr[6:0] == '0))
  else $error("gna_subgraph_cmd: descriptor request off its ring slot");

  status_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_req_valid && !status_req_ready |=> status_req_valid && $stable(
      status_req_addr
  ))
  else $error("gna_subgraph_cmd: status request dropped before it was taken");

  status_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_data_valid && !status_data_ready |=> status_data_valid)
  else $error("gna_subgraph_cmd: status beat dropped before it was taken");

  status_at_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_req_valid |-> (status_req_addr == desc_addr + AddrWidth'(BeatBytes)))
  else $error("gna_subgraph_cmd: status record written off its descriptor");

  status_strobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_data_valid |-> (status_strb == StatusStrobes))
  else $error("gna_subgraph_cmd: status beat strobes outside the record");

  status_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(status_req_valid) |-> units_idle)
  else $error("gna_subgraph_cmd: status record requested while a unit or memory is busy");

  // Memory errors reported up to MemErrLatency cycles after an abort were
  // taken at the ports no later than its access phase, so they come first
  abort_behind_memory_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (abort && !err_valid) ##[0:MemErrLatency] (mem_err_valid && busy && !err_valid)
      |=> err_valid && (err_code != ErrAbort))
  else $error("gna_subgraph_cmd: an abort replaced a memory error taken at the ports before it");

  abort_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort && !err_valid |-> ##[1:MemErrLatency+1] err_valid)
  else $error("gna_subgraph_cmd: an abort not reported within the memory error latency");

  abort_before_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      abort |-> !status_req_valid [* MemErrLatency + 2])
  else $error("gna_subgraph_cmd: status record requested before the abort reached the errors");

  error_shown_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_shown |-> mem_idle && !busy)
  else $error("gna_subgraph_cmd: error shown while the batch holds the ring or the memory");

  // Ring and interrupt
  head_steps_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_advance |=> $stable(head))
  else $error("gna_subgraph_cmd: ring head moved outside the end of a batch");

  // Counters
  counters_zero_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_counters |=> counters_zero [* 2])
  else $error("gna_subgraph_cmd: a counter reads non-zero right after CLEAR_COUNTERS");

  irq_follows_registers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq == |(irq_status & irq_enable))
  else $error("gna_subgraph_cmd: interrupt differs from its registers");

endmodule

bind gna_subgraph_cmd gna_subgraph_cmd_checker u_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .busy             (busy),
    .epoch_taken      (epoch_taken_q),
    .desc_invalid     (desc_invalid),
    .hops             (cfg.hops),
    .start            (ctrl.start),
    .stop             (ctrl.stop),
    .finish           (ctrl.finish),
    .batch_end        (ctrl.batch_end),
    .hops_done        (ctrl.hops_done),
    .units_idle       (all_idle),
    .result_valid     (result.valid),
    .result_hop       (result.hop),
    .result_data_err  (result.data_err),
    .edge_cap_seen    (edge_cap_seen),
    .write_edge_error (write_edge_error_i),
    .desc_req_valid   (desc_rd.req_valid),
    .desc_req_ready   (desc_rd.req_ready),
    .desc_req_addr    (desc_rd.req_addr),
    .desc_addr        (desc_addr_q),
    .status_req_valid (status_wr.req_valid),
    .status_req_ready (status_wr.req_ready),
    .status_req_addr  (status_wr.req_addr),
    .status_data_valid(status_wr.data_valid),
    .status_data_ready(status_wr.data_ready),
    .status_strb      (status_wr.strb),
    .head_advance     (batch_done),
    .head             (head),
    .irq_status       (irq_status),
    .irq_enable       (irq_enable),
    .irq              (irq_o),
    .abort            (abortable && abort_req),
    .mem_err_valid    (mem_ctrl.err_valid),
    .err_valid        (err_valid),
    .err_shown        (err_shown),
    .mem_idle         (mem_ctrl.rd_idle && mem_ctrl.wr_idle),
    .err_code         (err_code),
    .clear_counters   (clear_counters),
    .counters_zero    (counters == '0)
);
