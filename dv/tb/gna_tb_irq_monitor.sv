// Interrupt monitor

module gna_tb_irq_monitor
  import gna_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        irq_i,
    output int unsigned rises_o
);

  // Pin samples of the last three edges
  logic [2:0] reset_history;
  logic irq_before;

  // Begin neither in reset nor operating, which holds until three pin samples are in
  initial reset_history = 3'b011;

  always @(posedge clk_i) reset_history <= {reset_history[1:0], rst_ni};

  // The block follows the pin two edges late
  logic in_reset;
  logic operating;

  assign in_reset  = reset_history[2:1] === 2'b00;
  assign operating = reset_history === 3'b111 && rst_ni === 1'b1;

  default clocking @(posedge clk_i);
  endclocking

  // Interrupt low in reset and known out of it
  assert property (in_reset |-> irq_i === 1'b0)
  else tb_error("irq_o high while the block is in reset");

  assert property (operating |-> !$isunknown(irq_i))
  else tb_error("irq_o unknown out of reset");

  // Count rising edges out of reset
  initial rises_o = 0;

  always @(posedge clk_i) begin
    irq_before <= irq_i === 1'b1;
    if (operating && irq_i === 1'b1 && !irq_before) rises_o <= rises_o + 1;
  end

endmodule
