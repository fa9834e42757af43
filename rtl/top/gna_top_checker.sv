// Clock gate checks of the top level

module gna_top_checker (
    input logic clk_i,
    input logic rst_n,
    input logic edge_en,
    input logic edge_inputs,
    input logic sched_en,
    input logic sched_inputs,
    input logic gather_en,
    input logic gather_inputs,
    input logic simd_en,
    input logic simd_inputs,
    input logic abc_en,
    input logic abc_inputs,
    input logic comb_en,
    input logic comb_inputs,
    input logic mem_en,
    input logic mem_inputs,
    input logic cmd_en,
    input logic cmd_inputs
);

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

  // Every gate is open in reset
  gates_open_in_reset :
  assert property (@(posedge clk_i) (rst_n === 1'b0)
      |-> edge_en && sched_en && gather_en && simd_en && abc_en && comb_en && mem_en && cmd_en)
  else $error("gna_top: a clock gate is closed in reset");

endmodule

// Inputs are listed here independently of the enables, as the valid signals of
// every interface that a unit receives
bind gna_top gna_top_checker u_top_checker (
    .clk_i(clk_i),
    .rst_n(rst_n),
    .edge_en(edge_en),
    .edge_inputs(ctrl.pass_start || edge_rd.rsp_valid || rec.ready && rec.valid),
    .sched_en(sched_en),
    .sched_inputs (ctrl.pass_start || rec.valid || (|work.free_valid) || work.retire_valid
                   || tile.open_ready && tile.open_valid || greq.ready && greq.valid
                   || work.final_ready && work.final_valid),
    .gather_en(gather_en),
    .gather_inputs(ctrl.pass_start || greq.valid || gather_rd.rsp_valid),
    .simd_en(simd_en),
    .simd_inputs  (ctrl.pass_start || work.open_valid || work.final_valid || (|beat.valid)
                   || bias.valid || abc_wr.valid && abc_wr.ready),
    .abc_en(abc_en),
    .abc_inputs   (ctrl.pass_start || tile.open_valid || abc_wr.valid || abc_rd.rd_valid
                   || abc_rd.release_valid || abc_rd.tile_ready && abc_rd.tile_valid),
    .comb_en(comb_en),
    .comb_inputs(ctrl.pass_start || abc_rd.tile_valid || weight_rd.rsp_valid || back_wr.rsp_valid),
    .mem_en(mem_en),
    .mem_inputs   (desc_rd.req_valid || edge_rd.req_valid || gather_rd.req_valid
                   || weight_rd.req_valid || status_wr.req_valid || back_wr.req_valid
                   || status_wr.data_valid || back_wr.data_valid || m_axi_rvalid_i
                   || m_axi_bvalid_i),
    .cmd_en(cmd_en),
    .cmd_inputs   (psel_i || desc_rd.rsp_valid || status_wr.rsp_valid || ctrl.mem_err_valid
                   || ctrl.edge_err_valid || ctrl.comb_tile_done)
);
