// Clock gate checks of the top level

module gna_top_checker
  import gna_pkg::*;
#(
    parameter int unsigned Copies = 1
) (
    input logic              clk_i,
    input logic              rst_n,
    input logic              pass_start,
    input logic              stop,
    input logic              ctrl_pending,
    input logic              status_req,
    input logic              desc_req,
    input logic              mem_rd_error,
    input logic              port_error,
    input logic              err_valid,
    input logic              err_shown,
    input logic              mem_idle,
    input logic [       3:0] err_code,
    input logic              abort_pending,
    input logic [Copies-1:0] copy_start,
    input logic [Copies-1:0] copy_stop,
    input logic              edge_en,
    input logic              edge_inputs,
    input logic              sched_en,
    input logic              sched_inputs,
    input logic              gather_en,
    input logic              gather_inputs,
    input logic              simd_en,
    input logic              simd_inputs,
    input logic              abc_en,
    input logic              abc_inputs,
    input logic              comb_en,
    input logic              comb_inputs,
    input logic              mem_en,
    input logic              mem_inputs,
    input logic              cmd_en,
    input logic              cmd_inputs
);

  // An error response taken at the ports while no error is held and no abort
  // is on its way is the first error, even with an ABORT written in the same
  // cycle or later
  first_error_response :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1)
      port_error && !err_valid && !abort_pending
      |-> ##(MemErrLatency + 1) err_valid && (err_code != 4'(ERR_ABORT)))
  else $error("gna_top: an error response reported after a later abort");

  // STATUS.ERROR and the error registers show an error only once the job's
  // reads and writes have all completed
  error_shown_after_drain :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) err_shown |-> mem_idle)
  else $error("gna_top: error shown while a read or write of the job is outstanding");

  // The memory interface's own halt after an error response ends by itself, so
  // the command unit must raise the stop before it does. A failed status write
  // raises no stop, so only read errors are checked here.
  stop_follows_read_error :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1)
      mem_rd_error |-> ##[0:MemHaltCycles] stop)
  else $error("gna_top: no stop within the memory interface's halt after a read error");

  // No input arrives at a unit whose clock is stopped
  edge_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !edge_en |-> !edge_inputs)
  else $error("gna_top: input to the edge unit while its clock is stopped");

  sched_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !sched_en |-> !sched_inputs)
  else $error("gna_top: input to the scheduler while its clock is stopped");

  gather_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !gather_en |-> !gather_inputs)
  else $error("gna_top: input to the gather unit while its clock is stopped");

  simd_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !simd_en |-> !simd_inputs)
  else $error("gna_top: input to the SIMD cores while their clock is stopped");

  abc_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !abc_en |-> !abc_inputs)
  else $error("gna_top: input to the buffer coordinator while its clock is stopped");

  comb_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !comb_en |-> !comb_inputs)
  else $error("gna_top: input to the combination engine while its clock is stopped");

  mem_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !mem_en |-> !mem_inputs)
  else $error("gna_top: input to the memory interface while its clock is stopped");

  cmd_gated_quiet :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) !cmd_en |-> !cmd_inputs)
  else $error("gna_top: input to the command unit while its clock is stopped");

  // Every copy of the pass control follows gna_cmd by CtrlLatency cycles. A
  // copy in a gated unit lags if the gate closes too early, so this also checks
  // that the gates stay open until the copies have settled.
  copies_follow_start :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) $past(
      rst_n, CtrlLatency
  ) === 1'b1 |-> copy_start == {Copies{$past(
      pass_start, CtrlLatency
  )}})
  else $error("gna_top: a unit's copy of the pass start differs from gna_cmd's, delayed");

  copies_follow_stop :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) $past(
      rst_n, CtrlLatency
  ) === 1'b1 |-> copy_stop == {Copies{$past(
      stop, CtrlLatency
  )}})
  else $error("gna_top: a unit's copy of the stop differs from gna_cmd's, delayed");

  // Read the units' idle reports only once they reflect the start or stop
  pass_open_until_seen :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1)
      pass_start |=> (!pass_start && !status_req)[*CtrlLatency + 1])
  else $error("gna_top: a pass ended before the units could report on its start");

  stop_held_until_seen :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) $rose(
      stop
  ) |-> (stop && !status_req) [* CtrlLatency + 2])
  else $error("gna_top: a job drained before the units could report on its stop");

  // Start a job's reads only once the units have dropped the last stop
  fetch_after_stop_settled :
  assert property (@(posedge clk_i) disable iff (rst_n !== 1'b1) desc_req |-> !ctrl_pending)
  else $error("gna_top: a descriptor or bias read while the units still see a stop");

  // Every gate is open in reset
  gates_open_in_reset :
  assert property (@(posedge clk_i) (rst_n === 1'b0)
      |-> edge_en && sched_en && gather_en && simd_en && abc_en && comb_en && mem_en && cmd_en)
  else $error("gna_top: a clock gate is closed in reset");

endmodule

// Inputs are listed here independently of the enables, as the valid signals of
// every interface that a unit receives
bind gna_top gna_top_checker #(
    .Copies(25)
) u_top_checker (
    .clk_i(clk_i),
    .rst_n(rst_n),
    .pass_start(ctrl.pass_start),
    .stop(ctrl.stop),
    .ctrl_pending(ctrl.ctrl_pending),
    .status_req(mem_wr[WR_STATUS].req_valid),
    .desc_req(mem_rd[RD_DESC].req_valid),
    .mem_rd_error(u_mem.rd_error_now),
    .port_error(u_mem.rd_error_now || u_mem.wr_error_now),
    .err_valid(u_cmd.err_valid),
    .err_shown(u_cmd.err_shown),
    .mem_idle(ctrl.mem_rd_idle && ctrl.mem_wr_idle),
    .err_code(u_cmd.err_code),
    .abort_pending(u_cmd.abort_pending),
    .copy_start({
      u_edge.pass_start,
      u_edge.fetch_start,
      u_edge.bitmap_start,
      u_edge.record_start,
      u_sched.pass_start,
      u_gather.pass_start,
      u_gather.banks_start,
      u_gather.stage_start,
      u_simd.pass_start,
      u_simd.g_core[0].core_start,
      u_simd.g_core[1].core_start,
      u_simd.g_core[2].core_start,
      u_simd.g_core[3].core_start,
      u_abc.pass_start,
      u_comb.pass_start,
      u_comb.feed_start,
      u_comb.out_start,
      u_comb.g_row_group[0].group_start,
      u_comb.g_row_group[1].group_start,
      u_comb.g_row_group[2].group_start,
      u_comb.g_row_group[3].group_start,
      u_comb.g_row_group[4].group_start,
      u_comb.g_row_group[5].group_start,
      u_comb.g_row_group[6].group_start,
      u_comb.g_row_group[7].group_start
    }),
    .copy_stop({
      u_edge.stop,
      u_edge.fetch_stop,
      u_edge.bitmap_stop,
      u_edge.record_stop,
      u_sched.stop,
      u_gather.stop,
      u_gather.banks_stop,
      u_gather.stage_stop,
      u_simd.stop,
      u_simd.g_core[0].core_stop,
      u_simd.g_core[1].core_stop,
      u_simd.g_core[2].core_stop,
      u_simd.g_core[3].core_stop,
      u_abc.stop,
      u_comb.stop,
      u_comb.feed_stop,
      u_comb.out_stop,
      u_comb.g_row_group[0].group_stop,
      u_comb.g_row_group[1].group_stop,
      u_comb.g_row_group[2].group_stop,
      u_comb.g_row_group[3].group_stop,
      u_comb.g_row_group[4].group_stop,
      u_comb.g_row_group[5].group_stop,
      u_comb.g_row_group[6].group_stop,
      u_comb.g_row_group[7].group_stop
    }),
    .edge_en(edge_en),
    .edge_inputs(ctrl.pass_start || mem_rd[RD_EDGE].rsp_valid || rec.ready && rec.valid),
    .sched_en(sched_en),
    .sched_inputs (ctrl.pass_start || rec.valid || (|work.free_valid) || work.retire_valid
                   || tile.open_ready && tile.open_valid || greq.ready && greq.valid
                   || work.final_ready && work.final_valid),
    .gather_en(gather_en),
    .gather_inputs(ctrl.pass_start || greq.valid || mem_rd[RD_GATHER].rsp_valid),
    .simd_en(simd_en),
    .simd_inputs  (ctrl.pass_start || work.open_valid || work.final_valid || (|beat.valid)
                   || bias.valid || abc_wr.valid && abc_wr.ready),
    .abc_en(abc_en),
    .abc_inputs   (ctrl.pass_start || tile.open_valid || abc_wr.valid || abc_rd.rd_valid
                   || abc_rd.release_valid || abc_rd.tile_ready && abc_rd.tile_valid),
    .comb_en(comb_en),
    .comb_inputs  (ctrl.pass_start || abc_rd.tile_valid || mem_rd[RD_WEIGHT].rsp_valid
                   || mem_wr[WR_BACK].rsp_valid || mem_wr[WR_BACK].sent_valid),
    .mem_en(mem_en),
    .mem_inputs   (mem_rd[RD_DESC].req_valid || mem_rd[RD_EDGE].req_valid
                   || mem_rd[RD_GATHER].req_valid || mem_rd[RD_WEIGHT].req_valid
                   || mem_wr[WR_STATUS].req_valid || mem_wr[WR_BACK].req_valid
                   || mem_wr[WR_STATUS].data_valid || mem_wr[WR_BACK].data_valid || m_axi_rvalid_i
                   || m_axi_bvalid_i),
    .cmd_en(cmd_en),
    .cmd_inputs   (psel_i || mem_rd[RD_DESC].rsp_valid || mem_wr[WR_STATUS].rsp_valid
                   || ctrl.mem_err_valid || ctrl.edge_err_valid || ctrl.comb_tile_done)
);
