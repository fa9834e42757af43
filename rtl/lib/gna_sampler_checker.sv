// Sampler checks

module gna_sampler_checker
  import gna_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      clear_i,
    input logic    [DegreeWidth-1:0] sample_limit_i,
    input logic    [           31:0] seed_i,
    input logic                      vertex_valid_i,
    input logic                      vertex_ready_o,
    input vertex_t                   vertex_i,
    input logic    [           31:0] vertex_base_i,
    input logic    [           31:0] vertex_degree_i,
    input logic                      item_valid_o,
    input logic                      item_ready_i,
    input logic                      item_head_o,
    input logic                      item_last_o,
    input vertex_t                   item_vertex_o,
    input logic    [DegreeWidth-1:0] item_count_o,
    input logic    [           31:0] item_position_o,
    input logic                      busy_o
);

  logic item_fire;
  logic [DegreeWidth-1:0] items_left_q;

  assign item_fire = item_valid_o && item_ready_i;

  // Count the positions still owed to the current header
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      items_left_q <= '0;
    end else if (item_fire) begin
      if (item_head_o) begin
        items_left_q <= item_count_o;
      end else begin
        items_left_q <= items_left_q - 1'b1;
      end
    end
  end

  // A clear drops the vertex and the items in flight, so a clear in the first
  // cycle frees both sides of the rule
  vertex_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      vertex_valid_i && !vertex_ready_o && !clear_i |=> vertex_valid_i && $stable(
      {vertex_i, vertex_base_i, vertex_degree_i, sample_limit_i, seed_i}
  ))
  else $error("gna_sampler: vertex changed while not accepted");

  limit_in_range :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      vertex_valid_i |-> (sample_limit_i != '0) && (sample_limit_i <= DegreeWidth'(MaxSample)))
  else $error("gna_sampler: sample limit outside 1 to %0d", MaxSample);

  item_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      item_valid_o && !item_ready_i && !clear_i |=> item_valid_o && $stable(
      {item_head_o, item_last_o, item_vertex_o, item_count_o, item_position_o}
  ))
  else $error("gna_sampler: item changed while not accepted");

  head_count :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      item_valid_o && item_head_o |-> (item_count_o <= DegreeWidth'(MaxSample)))
  else $error("gna_sampler: header count above the sample maximum");

  head_after_positions :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      item_valid_o && item_head_o |-> (items_left_q == '0) && (item_last_o == (item_count_o == '0)))
  else $error("gna_sampler: header before the previous vertex ended, or with a wrong last flag");

  position_in_record :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || clear_i)
      item_valid_o && !item_head_o |-> (items_left_q != '0) && (item_last_o == (items_left_q == 1)))
  else $error("gna_sampler: position outside a vertex, or with a wrong last flag");

  busy_with_items :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) item_valid_o |-> busy_o)
  else $error("gna_sampler: item while not busy");

endmodule

bind gna_sampler gna_sampler_checker u_sampler_checker (.*);
