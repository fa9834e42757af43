// Bypass write checks

module gna_comb_bypass_checker
  import gna_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           flush_i,
    input logic           base_done_i,
    input addr_t          out_addr_i,
    input logic    [31:0] out_stride_i,
    input vertex_t        first_i,
    input addr_t          tile_row_addr_i,
    input addr_t          map_base_i,
    input addr_t          map_offset_i,
    input addr_t          tile_map_addr_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (rst_ni !== 1'b1);

  // Multiply with the carry a step behind gives the whole product
  row_multiply_whole :
  assert property (base_done_i && !flush_i
                   |-> tile_row_addr_i == out_addr_i + addr_t'(first_i) * addr_t'(out_stride_i))
  else
    $error(
        "gna_comb_bypass: tile row address %h, expected %h",
        tile_row_addr_i,
        out_addr_i + addr_t'(first_i) * addr_t'(out_stride_i)
    );

  // Halved bitmap add gives the whole sum
  map_add_whole :
  assert property (base_done_i && !flush_i |-> tile_map_addr_i == map_base_i + map_offset_i)
  else
    $error(
        "gna_comb_bypass: tile bitmap address %h, expected %h",
        tile_map_addr_i,
        map_base_i + map_offset_i
    );

  // Tiles at vertex 0 and past it
  base_done_zero :
  cover property (base_done_i && (map_offset_i == '0));

  base_done_offset :
  cover property (base_done_i && (map_offset_i != '0));

endmodule

bind gna_comb_bypass gna_comb_bypass_checker u_bypass_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flush_i        (flush_i),
    .base_done_i    ((state_q == BypassBase) && (mul_plier_q == '0)),
    .out_addr_i     (out_addr_i),
    .out_stride_i   (out_stride_i),
    .first_i        (map_first_q),
    .tile_row_addr_i(mul_product),
    .map_base_i     (map_addr_q),
    .map_offset_i   (map_offset),
    .tile_map_addr_i(tile_map_addr)
);
