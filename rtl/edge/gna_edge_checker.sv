// Edge unit checks

module gna_edge_checker
  import gna_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            stop_i,
    input logic                            pass_start_i,
    input vertex_t                         first_i,
    input logic                            degree_zero_i,
    input logic                            skip_en_i,
    // Records
    input logic                            rec_valid_i,
    input logic                            rec_ready_i,
    input logic                            rec_head_i,
    input vertex_t                         rec_vertex_i,
    input logic        [  DegreeWidth-1:0] rec_degree_i,
    input logic signed [              7:0] rec_weight_i,
    input bitmap_t                         rec_bitmap_i,
    input logic                            rec_last_i,
    // Reads
    input logic                            req_valid_i,
    input logic                            req_ready_i,
    input addr_t                           req_addr_i,
    input logic        [ReqBeatsWidth-1:0] req_beats_m1_i,
    input read_tag_t                       req_tag_i,
    input logic                            rsp_valid_i,
    input logic                            rsp_expected_i,
    input logic                            idle_i
);

  logic rec_fire;
  logic [DegreeWidth-1:0] edges_left_q;
  logic seen_head_q;
  vertex_t last_vertex_q;

  assign rec_fire = rec_valid_i && rec_ready_i;

  // Track the record being sent
  always_ff @(posedge clk_i) begin
    if (!rst_ni || stop_i || pass_start_i) begin
      edges_left_q <= '0;
      seen_head_q  <= 1'b0;
    end else if (rec_fire) begin
      if (rec_head_i) begin
        edges_left_q  <= rec_degree_i;
        seen_head_q   <= 1'b1;
        last_vertex_q <= rec_vertex_i;
      end else begin
        edges_left_q <= edges_left_q - 1'b1;
      end
    end
  end

  rec_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      rec_valid_i && !rec_ready_i |=> rec_valid_i && $stable(
      {rec_head_i, rec_vertex_i, rec_degree_i, rec_weight_i, rec_bitmap_i, rec_last_i}
  ))
  else $error("gna_edge: record beat changed while not accepted");

  header_degree :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      rec_valid_i && rec_head_i |-> (rec_degree_i <= DegreeWidth'(MaxSample)))
  else $error("gna_edge: header degree above the sample maximum");

  header_after_record :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      rec_valid_i && rec_head_i |-> (edges_left_q == '0))
  else $error("gna_edge: header before the previous record ended");

  edge_in_record :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      rec_valid_i && !rec_head_i |-> (edges_left_q != '0))
  else $error("gna_edge: edge beat outside a record");

  header_last :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      rec_valid_i && rec_head_i |-> (rec_last_i == (rec_degree_i == '0)))
  else $error("gna_edge: header last flag does not match its degree");

  edge_last :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      rec_valid_i && !rec_head_i |-> (rec_last_i == (edges_left_q == DegreeWidth'(1))))
  else $error("gna_edge: edge last flag misplaced");

  first_vertex :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      rec_valid_i && rec_head_i && !seen_head_q |-> (rec_vertex_i == first_i))
  else $error("gna_edge: first record is not the first vertex of the pass");

  vertex_order :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      rec_valid_i && rec_head_i && seen_head_q |-> (rec_vertex_i == last_vertex_q + 1'b1))
  else $error("gna_edge: records out of vertex order");

  transform_degree :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      rec_valid_i && degree_zero_i |-> rec_head_i && (rec_degree_i == '0))
  else $error("gna_edge: edge beat in a transform pass");

  bitmap_without_skip :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      rec_valid_i && !skip_en_i |-> (rec_bitmap_i == '1))
  else $error("gna_edge: bitmap read with skipping off");

  req_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      req_valid_i && !req_ready_i |=> req_valid_i && $stable(
      {req_addr_i, req_beats_m1_i, req_tag_i}
  ))
  else $error("gna_edge: read request changed while not accepted");

  req_aligned :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      req_valid_i |-> (req_addr_i[5:0] == '0))
  else $error("gna_edge: unaligned read request");

  // The top two tag bits name the stream, and stream 3 is the bitmap cache
  no_bitmap_read :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      req_valid_i && !skip_en_i |-> (req_tag_i[ReadTagWidth-1-:2] != 2'd3))
  else $error("gna_edge: bitmap read with skipping off");

  transform_reads :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      req_valid_i && degree_zero_i |-> (req_tag_i[ReadTagWidth-1-:2] == 2'd3))
  else $error("gna_edge: edge list read in a transform pass");

  // Every beat must land in a reserved and empty ring slot
  rsp_reserved :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i) rsp_valid_i |-> rsp_expected_i)
  else $error("gna_edge: read beat without a reserved slot");

  busy_after_start :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i) pass_start_i |=> !idle_i)
  else $error("gna_edge: idle right after pass start");

  idle_without_records :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop_i)
      idle_i |-> !rec_valid_i && !req_valid_i)
  else $error("gna_edge: idle while holding a record or a request");

endmodule

bind gna_edge gna_edge_checker u_edge_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .stop_i        (stop),
    .pass_start_i  (pass_start),
    .first_i       (pass_cfg.first),
    .degree_zero_i (pass_cfg.degree_zero),
    .skip_en_i     (pass_cfg.skip_en),
    .rec_valid_i   (rec.valid),
    .rec_ready_i   (rec.ready),
    .rec_head_i    (rec.head),
    .rec_vertex_i  (rec.vertex),
    .rec_degree_i  (rec.degree),
    .rec_weight_i  (rec.weight),
    .rec_bitmap_i  (rec.bitmap),
    .rec_last_i    (rec.last),
    .req_valid_i   (mem_rd.req_valid),
    .req_ready_i   (mem_rd.req_ready),
    .req_addr_i    (mem_rd.req_addr),
    .req_beats_m1_i(mem_rd.req_beats_m1),
    .req_tag_i     (mem_rd.req_tag),
    .rsp_valid_i   (rsp_valid_q),
    .rsp_expected_i(rsp_expected),
    .idle_i        (ctrl.edge_idle)
);
