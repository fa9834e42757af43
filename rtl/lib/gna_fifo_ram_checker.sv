// RAM FIFO checks

module gna_fifo_ram_checker #(
    parameter int unsigned Depth = 64,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [CountWidth-1:0] count_q,
    input logic [CountWidth-1:0] ram_count_q,
    input logic [           1:0] stage_count_q,
    input logic                  ram_read_q
);

  logic [CountWidth+1:0] held;
  logic [           2:0] reserved;

  assign held = (CountWidth + 2)'(ram_count_q) + (CountWidth + 2)'(stage_count_q)
      + (CountWidth + 2)'(ram_read_q);
  assign reserved = 3'(stage_count_q) + 3'(ram_read_q);

  entries_conserved :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      held == (CountWidth + 2)'(count_q))
  else $error("gna_fifo_ram: entries lost or doubled");

  head_shown :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      (count_q == '0) || (stage_count_q != '0))
  else $error("gna_fifo_ram: head entry not in the stage");

  stage_in_range :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) reserved <= 3'd3)
  else $error("gna_fifo_ram: stage overfilled");

  ram_ahead :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      (ram_count_q == '0) || (reserved >= 3'd2))
  else $error("gna_fifo_ram: RAM holds entries while the stage runs low");

  ram_used :
  cover property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) ram_count_q != '0);

endmodule

bind gna_fifo_ram gna_fifo_ram_checker #(.Depth(Depth)) u_fifo_ram_checker (.*);
