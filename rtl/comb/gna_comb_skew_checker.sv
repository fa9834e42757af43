// Skew buffer checks

module gna_comb_skew_checker
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    localparam int unsigned RowWidth = $clog2(Dim),
    localparam int unsigned AgeWidth = $clog2(Dim + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic                 feed_valid_i,
    input logic                 feed_first_i,
    input logic                 fill_i,
    input logic  [RowWidth-1:0] fill_row_i,
    input beat_t                fill_data_i,
    input logic  [     Dim-1:0] take,
    input logic  [     Dim-1:0] take_next,
    input logic  [     Dim-1:0] take_after,
    input logic  [     Dim-1:0] late,
    input logic  [     Dim-1:0] early,
    input logic  [         1:0] clash,
    input beat_t [     Dim-1:0] next_block
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (rst_ni !== 1'b1);

  localparam int unsigned Banks = 2;

  beat_t [     Dim-1:0] filled_q;
  logic  [     Dim-1:0] bank_rows   [Banks];
  logic  [AgeWidth-1:0] group_age_q;

  // Count the cycles since the first step of the last group, up to Dim
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      group_age_q <= AgeWidth'(Dim);
    end else if (feed_valid_i && feed_first_i) begin
      group_age_q <= AgeWidth'(1);
    end else if (group_age_q != AgeWidth'(Dim)) begin
      group_age_q <= group_age_q + 1'b1;
    end
  end

  // Groups reach the feed at least Dim cycles apart, so that at most two rows of a bank
  // take in one cycle
  groups_apart :
  assert property (feed_valid_i && feed_first_i && !flush_i |-> group_age_q == AgeWidth'(Dim))
  else $error("gna_comb_skew: group started %0d cycles after the one before", group_age_q);

  // Keep the last block filled into each row
  always_ff @(posedge clk_i) begin
    if (fill_i) begin
      filled_q[fill_row_i] <= fill_data_i;
    end
  end

  for (genvar r = 0; r < Dim; r++) begin : g_row
    assign bank_rows[0][r] = (r % Banks == 0);
    assign bank_rows[1][r] = (r % Banks == 1);

    // Each row takes the block last filled for it
    block_as_filled :
    assert property (take[r] |-> next_block[r] == filled_q[r])
    else $error("gna_comb_skew: row %0d took a block other than the one filled for it", r);

    // A block read early is not refilled before its take
    early_not_refilled :
    assert property (early[r] |=> !(fill_i && (fill_row_i == RowWidth'(r))))
    else $error("gna_comb_skew: row %0d refilled after its early read", r);
  end

  // The predicted takes are the real ones
  take_predicted :
  assert property (!flush_i |=> take == $past(take_next))
  else $error("gna_comb_skew: row take not predicted a cycle ahead");

  // Each bank serves one row per cycle
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    one_late_read :
    assert property ($onehot0(late & bank_rows[b]))
    else $error("gna_comb_skew: two rows of bank %0d read in the same cycle", b);

    early_read_free :
    assert property (clash[b] |-> (late & bank_rows[b]) == '0)
    else $error("gna_comb_skew: bank %0d needed for an early and a late read", b);

    two_takes_at_most :
    assert property ($countones(take_after & bank_rows[b]) <= 2)
    else $error("gna_comb_skew: more than two rows of bank %0d take in one cycle", b);
  end


  // Two rows take together in one bank, in both banks, and beside row 0
  for (genvar b = 0; b < Banks; b++) begin : g_cover
    bank_read_early :
    cover property ((early & bank_rows[b]) != '0);
  end

  takes_across_banks :
  cover property (((take & bank_rows[0]) != '0) && ((take & bank_rows[1]) != '0));

  takes_beside_row0 :
  cover property (take[0] && ((take & bank_rows[0] & ~Dim'(1)) != '0));

endmodule

bind gna_comb_skew gna_comb_skew_checker #(.Dim(Dim)) u_skew_checker (.*);
