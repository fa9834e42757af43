// Array hold checks

module gna_comb_hold_checker
  import gna_pkg::*;
#(
    parameter int unsigned Dim = ArrayDim,
    parameter int unsigned Levels = 3,
    parameter int unsigned LaneStages = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    weight_wait_i,
    // Copies at their loads
    input logic [Dim-1:0][Dim-1:0] pe_hold_i,
    input logic [Dim-1:0]          bus_hold_i,
    input logic [Dim-1:0]          skew_hold_i,
    input logic                    bank_hold_i,
    input logic                    param_hold_i,
    input logic [Dim-2:0]          deskew_hold_i,
    input logic                    deskew_flag_hold_i,
    // Array activity
    input logic [Dim-1:0]          row_valid_i,
    input logic [Dim-1:0]          col_valid_i,
    input logic [Dim-1:0]          lane_valid_i,
    input logic                    perf_array_en_i,
    input logic                    perf_mac_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (rst_ni !== 1'b1);

  localparam int unsigned Settle = Levels + LaneStages + 1;

  logic       hold;
  logic [4:0] settled_q;

  assign hold = pe_hold_i[0][0];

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

  copies_follow_wait :
  assert property (settled_q == 5'(Settle) |-> hold == $past(weight_wait_i, Levels))
  else $error("gna_comb: array hold is not the weight wait of %0d cycles before", Levels);

  // The deskew holds over the gaps that the lanes pass on, and no result reaches it then
  deskew_follows :
  assert property (settled_q == 5'(Settle) |-> deskew_hold_i == {(Dim - 1) {$past(
      hold, LaneStages
  )}} && deskew_flag_hold_i == $past(
      hold, LaneStages
  ))
  else $error("gna_comb: deskew hold is not the array hold delayed by the lanes");

  deskew_gap :
  assert property (deskew_flag_hold_i |-> lane_valid_i == '0)
  else $error("gna_comb: a lane result reached the deskew while it was held");

  // A held array is not enabled, takes no operands and sends no result
  held_array_off :
  assert property (hold |=> !perf_array_en_i)
  else $error("gna_comb: array enabled while held");

  held_no_mac :
  assert property (hold |-> !perf_mac_i && col_valid_i == '0)
  else $error("gna_comb: array took operands or sent a result while held");

  // Holds with operands in flight, and holds that outlast the array's depth
  held_mid_group :
  cover property (hold && (row_valid_i != '0));

  held_long :
  cover property (hold [* 2 * Dim]);

endmodule

bind gna_comb gna_comb_hold_checker #(
    .Dim       (Dim),
    .LaneStages(LaneStages)
) u_hold_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .weight_wait_i     (weight_wait),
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
