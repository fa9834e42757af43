// Skew buffer checks

module gna_comb_skew_checker
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    localparam int unsigned RowWidth = $clog2(Dim),
    localparam int unsigned CountWidth = $clog2(Dim + 1),
    localparam int unsigned StepWidth = 9 + CountWidth,
    localparam int unsigned AgeWidth = $clog2(Dim + 1)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  flush_i,
    input logic  [       Dim-1:0]                hold_q,
    input logic                                  bank_hold_q,
    input logic                                  feed_valid_i,
    input logic                                  feed_first_i,
    input logic                                  feed_last_i,
    input logic  [           5:0]                feed_byte_i,
    input logic  [CountWidth-1:0]                feed_count_i,
    input logic  [       Dim-1:0][StepWidth-1:0] step_q,
    input logic  [       Dim-1:0][          7:0] weight_i,
    input logic  [       Dim-1:0]                row_valid_o,
    input logic  [       Dim-1:0][          7:0] col_weight_o,
    input logic  [       Dim-1:0]                take_held,
    input logic                                  fill_i,
    input logic  [  RowWidth-1:0]                fill_row_i,
    input beat_t                                 fill_data_i,
    input logic  [       Dim-1:0]                take,
    input logic  [       Dim-1:0]                take_next,
    input logic  [       Dim-1:0]                take_after,
    input logic  [       Dim-1:0]                late,
    input logic  [       Dim-1:0]                early,
    input logic  [           1:0]                clash,
    input beat_t [       Dim-1:0]                next_block
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (rst_ni !== 1'b1);

  localparam int unsigned Banks = 2;

  beat_t [     Dim-1:0] filled_q;
  logic  [     Dim-1:0] bank_rows   [Banks];
  logic  [AgeWidth-1:0] group_age_q;

  // Count the cycles since the first step of the last group, up to Dim, leaving out the
  // held cycles. The scheduler's gap stops in a weight wait, and the hold removes exactly
  // those cycles from the feed.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      group_age_q <= AgeWidth'(Dim);
    end else if (feed_valid_i && feed_first_i) begin
      group_age_q <= AgeWidth'(1);
    end else if ((group_age_q != AgeWidth'(Dim)) && !bank_hold_q) begin
      group_age_q <= group_age_q + 1'b1;
    end
  end

  // Groups reach the feed at least Dim cycles apart that are not held, so that at most two
  // rows of a bank take in one cycle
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
    assert property (take_held[r] |-> next_block[r] == filled_q[r])
    else $error("gna_comb_skew: row %0d took a block other than the one filled for it", r);

    // A block read early is not refilled before its take
    early_not_refilled :
    assert property (early[r] |=> !(fill_i && (fill_row_i == RowWidth'(r))))
    else $error("gna_comb_skew: row %0d refilled after its early read", r);
  end

  // The predicted takes are the real ones of the next cycle that is not held, and a
  // held row keeps its take
  take_predicted :
  assert property (!flush_i && !bank_hold_q |=> take == $past(take_next))
  else $error("gna_comb_skew: row take not predicted a cycle ahead");

  take_held_kept :
  assert property (!flush_i && bank_hold_q |=> take == $past(take))
  else $error("gna_comb_skew: row take changed while held");

  // Every row's copy of the hold agrees with the banks'
  row_copies_agree :
  assert property (hold_q == {Dim{bank_hold_q}})
  else $error("gna_comb_skew: hold copies of the rows disagree");

  // Count time in cycles that are not held. In that time, row r holds a step r + 1
  // cycles after it was fed and presents it a cycle later, and column c presents its
  // weight c + 2 cycles after the step, as without holds.
  localparam int unsigned Span = Dim + 1;

  logic [Span-1:0][StepWidth-1:0]      fed_q;
  logic [ Dim-1:0][      Dim-1:0][7:0] word_q;
  logic [ Dim-1:0]                     row_expected;
  logic [ Dim-1:0]                     col_checked;
  logic [ Dim-1:0]                     col_matches;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      fed_q <= '0;
    end else if (!bank_hold_q) begin
      fed_q <= {
        fed_q[Span-2:0], {feed_valid_i, feed_first_i, feed_last_i, feed_byte_i, feed_count_i}
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (!bank_hold_q) begin
      word_q <= {word_q[Dim-2:0], weight_i};
    end
  end

  for (genvar r = 0; r < Dim; r++) begin : g_align
    assign row_expected[r] = fed_q[r+1][StepWidth-1]
        && (CountWidth'(r) < fed_q[r+1][CountWidth-1:0]);
    assign col_checked[r] = fed_q[r+1][StepWidth-1];
    assign col_matches[r] = col_weight_o[r] == word_q[r][r];
  end

  rows_aligned :
  assert property (!bank_hold_q |-> step_q == fed_q[Dim-1:0] && row_valid_o == row_expected)
  else $error("gna_comb_skew: row steps out of step with the feed");

  columns_aligned :
  assert property (!bank_hold_q |-> (col_checked & ~col_matches) == '0)
  else $error("gna_comb_skew: column weights out of step with the feed");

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
