// Buffer coordinator checks

module gna_abc_checker
  import gna_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     stop,
    input logic [AbcBanks-1:0][1:0] state_q,
    input logic                     wr_valid,
    input logic                     wr_bank,
    input logic                     rd_valid,
    input logic                     release_valid
);

  localparam logic [1:0] Filling = 2'd1;
  localparam logic [1:0] Draining = 2'd3;

  logic read_bank;
  assign read_bank = (state_q[1] == Draining);

  // A bank is written only while filling
  write_to_filling :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop)
      wr_valid |-> state_q[wr_bank] == Filling)
  else $error("gna_abc: write to a bank that is not filling");

  // Reads only with a draining bank
  read_from_draining :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop)
      rd_valid |-> (state_q[0] == Draining || state_q[1] == Draining))
  else $error("gna_abc: read without a draining bank");

  // Never both banks draining
  one_draining :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      !(state_q[0] == Draining && state_q[1] == Draining))
  else $error("gna_abc: two banks draining");

  // The bank being read is never the bank being written
  no_write_while_read :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop)
      (wr_valid && rd_valid) |-> (wr_bank != read_bank))
  else $error("gna_abc: bank written while read");

  release_when_draining :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || stop)
      release_valid |-> (state_q[0] == Draining || state_q[1] == Draining))
  else $error("gna_abc: release without a draining bank");

endmodule

bind gna_abc gna_abc_checker u_abc_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .stop         (stop),
    .state_q      (state_q),
    .wr_valid     (wr.valid),
    .wr_bank      (wr.bank),
    .rd_valid     (rd.rd_valid),
    .release_valid(rd.release_valid)
);
