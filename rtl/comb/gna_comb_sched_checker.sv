// Combination scheduler checks

module gna_comb_sched_checker
  import gna_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           flush_i,
    input logic           start_i,
    input logic           base_done_i,
    input addr_t          out_addr_i,
    input logic    [31:0] out_stride_i,
    input vertex_t        first_i,
    input addr_t          tile_row_addr_i,
    input addr_t          bitmap_base_i,
    input addr_t          bitmap_offset_i,
    input addr_t          tile_bitmap_addr_i,
    input logic           row_high_i,
    input addr_t          row_addr_i,
    input addr_t          group_stride_i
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
        "gna_comb_sched: tile row address %h, expected %h",
        tile_row_addr_i,
        out_addr_i + addr_t'(first_i) * addr_t'(out_stride_i)
    );

  // Halved bitmap add gives the whole sum
  bitmap_add_whole :
  assert property (base_done_i && !flush_i
                   |-> tile_bitmap_addr_i == bitmap_base_i + bitmap_offset_i)
  else
    $error(
        "gna_comb_sched: tile bitmap address %h, expected %h",
        tile_bitmap_addr_i,
        bitmap_base_i + bitmap_offset_i
    );

  // Next group waits for the high half of the row address
  row_high_before_start :
  assert property (row_high_i |-> !start_i)
  else $error("gna_comb_sched: group started before its row address was complete");

  row_add_whole :
  assert property (row_high_i && !flush_i |=> row_addr_i == $past(row_addr_i, 2) + group_stride_i)
  else $error("gna_comb_sched: row address %h after a step of %h", row_addr_i, group_stride_i);

  // Tiles at vertex 0 and past it, and row steps
  base_done_zero :
  cover property (base_done_i && (bitmap_offset_i == '0));

  base_done_offset :
  cover property (base_done_i && (bitmap_offset_i != '0));

  row_step :
  cover property (row_high_i);

endmodule

bind gna_comb_sched gna_comb_sched_checker u_sched_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (flush_i),
    .start_i           (start),
    .base_done_i       ((tile_state_q == TileBase) && (mul_plier_q == '0)),
    .out_addr_i        (out_addr_i),
    .out_stride_i      (out_stride_i),
    .first_i           (bitmap_first_q),
    .tile_row_addr_i   (mul_product),
    .bitmap_base_i     (bitmap_base_q),
    .bitmap_offset_i   (bitmap_offset),
    .tile_bitmap_addr_i(tile_bitmap_addr),
    .row_high_i        (row_high_q),
    .row_addr_i        (row_addr_q),
    .group_stride_i    (group_stride_q)
);
