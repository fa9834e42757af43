// Array hold checks

module gna_comb_hold_checker
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    parameter int unsigned Levels = ArrayHoldLevels,
    parameter int unsigned LaneStages = 8,
    parameter int unsigned Groups = 8,
    parameter int unsigned MarkDelay = 5
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           flush_i,
    input logic                           weight_wait_i,
    // Hold tree
    input logic [    Groups-1:0]          row_group_i,
    input logic [    Groups-1:0]          col_group_i,
    input logic                           other_i,
    input logic [       Dim-1:0]          row_hold_i,
    input logic [       Dim-1:0]          col_hold_i,
    input logic                           param_tree_hold_i,
    input logic [LaneStages-1:0]          deskew_tree_hold_i,
    // Marks of the parameter buffer and its reads
    input logic [ MarkDelay-1:0]          marks_i,
    input logic                           mark_read_i,
    // Copies at their loads
    input logic [       Dim-1:0][Dim-1:0] pe_hold_i,
    input logic [       Dim-1:0]          bus_hold_i,
    input logic [       Dim-1:0]          skew_hold_i,
    input logic                           bank_hold_i,
    input logic                           param_hold_i,
    input logic [       Dim-2:0]          deskew_hold_i,
    input logic                           deskew_flag_hold_i,
    // Array activity
    input logic [       Dim-1:0]          row_valid_i,
    input logic [       Dim-1:0]          col_valid_i,
    input logic [       Dim-1:0]          lane_valid_i,
    input logic                           perf_array_en_i,
    input logic                           perf_mac_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (rst_ni !== 1'b1);

  localparam int unsigned Settle = Levels + LaneStages + 1;
  localparam int unsigned History = LaneStages + 1;

  logic               hold;
  logic [        4:0] settled_q;
  logic [History-1:0] flush_q;
  logic               tree_clear;
  logic               loads_clear;
  logic               array_unflushed;
  logic               deskew_unflushed;

  assign hold = pe_hold_i[0][0];

  assign tree_clear = (row_group_i == '0) && (col_group_i == '0) && !other_i
      && (row_hold_i == '0) && (col_hold_i == '0) && !param_tree_hold_i
      && (deskew_tree_hold_i == '0);

  assign loads_clear = (pe_hold_i == '0) && (bus_hold_i == '0) && (skew_hold_i == '0)
      && !bank_hold_i && !param_hold_i && (deskew_hold_i == '0) && !deskew_flag_hold_i;

  assign array_unflushed = flush_q[Levels-1:1] == '0;
  assign deskew_unflushed = flush_q[LaneStages:1] == '0;

  // Keep the flushes of the last cycles, bit i for the cycle i + 1 before
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_q <= '0;
    end else begin
      flush_q <= {flush_q[History-2:0], flush_i};
    end
  end

  // Count the cycles since reset, after which every copy has seen the scheduler's wait
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (settled_q != 5'(Settle)) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  // Every copy of the array, its feed, its buses and the parameter buffer agrees
  copies_agree :
  assert property (pe_hold_i == {(Dim * Dim) {hold}} && bus_hold_i == {Dim{hold}}
                   && skew_hold_i == {Dim{hold}} && bank_hold_i == hold && param_hold_i == hold)
  else $error("gna_comb: hold copies disagree");

  // A flush clears the levels of the tree, but not the copies at the loads
  copies_follow_wait :
  assert property (settled_q == 5'(Settle) |-> hold == ($past(
      weight_wait_i, Levels
  ) && array_unflushed))
  else $error("gna_comb: array hold is not the weight wait of %0d cycles before", Levels);

  // The deskew holds over the gaps that the lanes pass on, and no result reaches it then
  deskew_follows :
  assert property (settled_q == 5'(Settle) |-> deskew_hold_i == {(Dim - 1) {$past(
      hold, LaneStages
  ) && deskew_unflushed}} && deskew_flag_hold_i == ($past(
      hold, LaneStages
  ) && deskew_unflushed))
  else $error("gna_comb: deskew hold is not the array hold delayed by the lanes");

  // A flush clears the tree in one cycle and the copies at the loads in two, so a stop
  // of two cycles leaves no copy set when the unit's clock stops
  tree_flushed :
  assert property (flush_i |=> tree_clear)
  else $error("gna_comb: hold tree still set a cycle after the flush");

  loads_flushed :
  assert property (flush_i |=> ##1 loads_clear)
  else $error("gna_comb: hold copies at the loads still set two cycles after the flush");

  // A flush drops the marks in flight and reads no parameters in its cycle
  marks_flushed :
  assert property (flush_i |=> marks_i == '0)
  else $error("gna_comb: parameter mark still in flight a cycle after the flush");

  no_read_in_flush :
  assert property (flush_i |-> !mark_read_i)
  else $error("gna_comb: parameter read in a flush");

  deskew_gap :
  assert property (deskew_flag_hold_i |-> lane_valid_i == '0)
  else $error("gna_comb: a lane result reached the deskew while it was held");

  // A held array is not enabled, takes no operands and sends no result
  held_array_off :
  assert property (hold |=> !perf_array_en_i)
  else $error("gna_comb: array enabled while held");

  held_no_mac :
  assert property (hold |=> !perf_mac_i)
  else $error("gna_comb: array took operands while held");

  held_no_result :
  assert property (hold |-> col_valid_i == '0)
  else $error("gna_comb: array sent a result while held");

  // Holds with operands in flight, and holds that outlast the array's depth
  held_mid_group :
  cover property (hold && (row_valid_i != '0));

  held_long :
  cover property (hold [* 2 * Dim]);

  // Flushes that find the array held or a mark in flight
  flushed_held :
  cover property (flush_i && hold);

  flushed_mark :
  cover property (flush_i && (marks_i != '0));

endmodule

bind gna_comb gna_comb_hold_checker #(
    .Dim       (Dim),
    .LaneStages(LaneStages)
) u_hold_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .flush_i           (feed_flush),
    .weight_wait_i     (weight_wait),
    .row_group_i       (u_hold.row_group_q),
    .col_group_i       (u_hold.col_group_q),
    .other_i           (u_hold.other_q),
    .row_hold_i        (u_hold.row_hold_q),
    .col_hold_i        (u_hold.col_hold_q),
    .param_tree_hold_i (u_hold.param_hold_q),
    .deskew_tree_hold_i(u_hold.deskew_hold_q),
    .marks_i           (u_param.mark_q),
    .mark_read_i       (u_param.mark_read),
    .pe_hold_i         (u_array.held),
    .bus_hold_i        (u_array.bus_hold_q),
    .skew_hold_i       (u_skew.hold_q),
    .bank_hold_i       (u_skew.bank_hold_q),
    .param_hold_i      (u_param.hold_q),
    .deskew_hold_i     (u_deskew.hold_q),
    .deskew_flag_hold_i(u_deskew.flag_hold_q),
    .row_valid_i       (row_valid),
    .col_valid_i       (col_valid),
    .lane_valid_i      (lane_valid),
    .perf_array_en_i   (ctrl.perf_array_en),
    .perf_mac_i        (ctrl.perf_mac)
);
