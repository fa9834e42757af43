// Bypass write checks

module gna_comb_bypass_checker
  import gna_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    flush_i,
    input logic                    base_done_i,
    input logic                    mul_carry_i,
    input logic                    mul_add_i,
    input addr_t                   out_addr_i,
    input logic    [         31:0] out_stride_i,
    input vertex_t                 first_i,
    input addr_t                   tile_row_addr_i,
    input addr_t                   map_base_i,
    input addr_t                   map_offset_i,
    input addr_t                   tile_map_addr_i,
    input logic                    issue_i,
    input logic                    row_end_i,
    input logic                    tile_end_i,
    input logic                    row_carry_i,
    input logic                    block_carry_i,
    input logic    [AddrWidth-7:0] read_line_i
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

  // Carries from the low half of the multiply, taken by the next partial product, by the
  // high half alone or by the finished product
  logic carry_into_add;
  logic carry_into_high;
  logic carry_into_product;

  assign carry_into_add     = mul_carry_i && !base_done_i && mul_add_i && !flush_i;
  assign carry_into_high    = mul_carry_i && !base_done_i && !mul_add_i && !flush_i;
  assign carry_into_product = mul_carry_i && base_done_i && !flush_i;

  row_carry_into_add :
  cover property (carry_into_add);

  row_carry_into_high :
  cover property (carry_into_high);

  row_carry_into_product :
  cover property (carry_into_product);

  // Follow the row and block addresses with whole adds
  addr_t row_whole_q;
  addr_t block_whole_q;

  always_ff @(posedge clk_i) begin
    if (base_done_i) begin
      row_whole_q   <= tile_row_addr_i;
      block_whole_q <= tile_row_addr_i;
    end else if (issue_i && row_end_i && !tile_end_i) begin
      row_whole_q   <= row_whole_q + addr_t'(out_stride_i);
      block_whole_q <= row_whole_q + addr_t'(out_stride_i);
    end else if (issue_i && !row_end_i) begin
      block_whole_q <= block_whole_q + addr_t'(BlockBytes);
    end
  end

  // Halved row and block steps give the whole address
  read_line_whole :
  assert property (issue_i && !flush_i |-> read_line_i == block_whole_q[AddrWidth-1:6])
  else
    $error("gna_comb_bypass: read line %h, expected %h", read_line_i, block_whole_q[AddrWidth-1:6]);

  // Carries between the halves of a row step and of a block step
  logic row_step_carry;
  logic block_step_carry;

  assign row_step_carry   = issue_i && row_end_i && !tile_end_i && row_carry_i && !flush_i;
  assign block_step_carry = issue_i && !row_end_i && block_carry_i && !flush_i;

  row_step_carries :
  cover property (row_step_carry);

  block_step_carries :
  cover property (block_step_carry);

  // Count the carries since the last reset, for the end of the test
  int unsigned carries_into_add;
  int unsigned carries_into_high;
  int unsigned carries_into_product;
  int unsigned row_step_carries_seen;
  int unsigned block_step_carries_seen;

  always_ff @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      carries_into_add        <= 0;
      carries_into_high       <= 0;
      carries_into_product    <= 0;
      row_step_carries_seen   <= 0;
      block_step_carries_seen <= 0;
    end else begin
      carries_into_add        <= carries_into_add + int'(carry_into_add);
      carries_into_high       <= carries_into_high + int'(carry_into_high);
      carries_into_product    <= carries_into_product + int'(carry_into_product);
      row_step_carries_seen   <= row_step_carries_seen + int'(row_step_carry);
      block_step_carries_seen <= block_step_carries_seen + int'(block_step_carry);
    end
  end

  // A case run with +BYPASS_CARRY fails unless the carry reached all three
  final begin
    $display("%m: multiply carries into the next add %0d, the high half %0d, the product %0d",
             carries_into_add, carries_into_high, carries_into_product);
    $display("%m: carries between the halves of row steps %0d, of block steps %0d",
             row_step_carries_seen, block_step_carries_seen);
    if ($test$plusargs("BYPASS_CARRY")) begin
      if ((carries_into_add == 0) || (carries_into_high == 0) || (carries_into_product == 0)) begin
        $error("gna_comb_bypass: a use of the multiply carry was never seen");
      end
    end
  end

endmodule

bind gna_comb_bypass gna_comb_bypass_checker u_bypass_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .flush_i        (flush_i),
    .base_done_i    ((state_q == BypassBase) && (mul_plier_q == '0)),
    .mul_carry_i    ((state_q == BypassBase) && mul_carry_q),
    .mul_add_i      (mul_plier_q[0]),
    .out_addr_i     (out_addr_i),
    .out_stride_i   (out_stride_i),
    .first_i        (map_first_q),
    .tile_row_addr_i(mul_product),
    .map_base_i     (map_addr_q),
    .map_offset_i   (map_offset),
    .tile_map_addr_i(tile_map_addr),
    .issue_i        (issue),
    .row_end_i      (row_end),
    .tile_end_i     (tile_end),
    .row_carry_i    (row_low[AddrLowWidth]),
    .block_carry_i  (block_low[AddrLowWidth]),
    .read_line_i    (read.line)
);
