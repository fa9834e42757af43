// Processing element hold checks

module gna_comb_pe_checker (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               flush_i,
    input logic               hold_q,
    input logic               enabled_o,
    input logic               valid_o,
    input logic               first_o,
    input logic               last_o,
    input logic signed [ 7:0] feature_o,
    input logic signed [ 7:0] weight_o,
    input logic signed [15:0] product_q,
    input logic        [15:0] low_q,
    input logic        [15:0] high_q,
    input logic               carry_q,
    input logic               sign_q,
    input logic               high_valid_q,
    input logic               high_first_q,
    input logic               done_q,
    input logic               done_high_q
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (rst_ni !== 1'b1);

  // A held element keeps every register and reports no enable
  held_registers_stable :
  assert property (hold_q && !flush_i |=> $stable(
      {valid_o, first_o, last_o, feature_o, weight_o, product_q, low_q, high_q, carry_q, sign_q}
  ) && $stable(
      {high_valid_q, high_first_q, done_q, done_high_q}
  ))
  else $error("gna_comb_pe: %m changed a register while held");

  held_not_enabled :
  assert property (hold_q |-> !enabled_o)
  else $error("gna_comb_pe: %m enabled while held");

endmodule

bind gna_comb_pe gna_comb_pe_checker u_pe_checker (.*);
