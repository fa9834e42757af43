// FIFO handshake checks

module gna_fifo_checker #(
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic                  push_i,
    input logic                  pop_i,
    input logic                  full_o,
    input logic                  empty_o,
    input logic [CountWidth-1:0] count_o
);

  push_when_full :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i) !(push_i && full_o && !pop_i))
  else $error("gna_fifo: push while full");

  pop_when_empty :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1 || flush_i) !(pop_i && empty_o))
  else $error("gna_fifo: pop while empty");

  count_in_range :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !(count_o > CountWidth'(Depth)))
  else $error("gna_fifo: count out of range");

endmodule

bind gna_fifo gna_fifo_checker #(.Depth(Depth)) u_fifo_checker (.*);
