// Interrupt monitor

module gna_tb_irq_monitor
  import gna_pkg::ApbAddrWidth;
  import gna_pkg::ApbDataWidth;
  import gna_tb_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           irq_i,
    input  logic                           psel_i,
    input  logic                           penable_i,
    input  logic                           pwrite_i,
    input  logic        [ApbAddrWidth-1:0] paddr_i,
    input  logic        [ApbDataWidth-1:0] pwdata_i,
    input  logic                           pready_i,
    input  logic        [ApbDataWidth-1:0] prdata_i,
    output int unsigned                    rises_o
);

  localparam logic [ApbAddrWidth-1:0] IrqStatusOffset = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] IrqEnableOffset = 12'h010;
  localparam int unsigned Causes = 2;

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

  // Completed APB accesses to the interrupt registers
  logic completion;
  logic enable_write;
  logic status_write;
  logic status_read;

  assign completion   = operating && psel_i === 1'b1 && penable_i === 1'b1 && pready_i === 1'b1;
  assign enable_write = completion && pwrite_i && paddr_i == IrqEnableOffset;
  assign status_write = completion && pwrite_i && paddr_i == IrqStatusOffset;
  assign status_read  = completion && !pwrite_i && paddr_i == IrqStatusOffset;

  // Mirror the registers from the host's side. The block never clears an IRQ_STATUS bit by
  // itself, so the bits last read as set and not written 1 since are a lower bound of it.
  logic mirror_valid;
  logic [Causes-1:0] enable_mirror;
  logic [Causes-1:0] pending_mirror;

  initial mirror_valid = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      mirror_valid   <= 1'b1;
      enable_mirror  <= '0;
      pending_mirror <= '0;
    end else begin
      if (enable_write) enable_mirror <= pwdata_i[Causes-1:0];
      if (status_write) pending_mirror <= pending_mirror & ~pwdata_i[Causes-1:0];
      else if (status_read) pending_mirror <= prdata_i[Causes-1:0];
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // Interrupt low in reset and known out of it
  assert property (in_reset |-> irq_i === 1'b0)
  else tb_error("irq_o high while the block is in reset");

  assert property (operating |-> !$isunknown(irq_i))
  else tb_error("irq_o unknown out of reset");

  // Interrupt low while every cause is masked, from the cycle after the IRQ_ENABLE write
  assert property (operating && mirror_valid && enable_mirror == '0 |-> irq_i === 1'b0)
  else tb_error("irq_o high while IRQ_ENABLE is 0");

  // Interrupt high while a cause known to be pending is enabled
  assert property (operating && mirror_valid && (pending_mirror & enable_mirror) != '0
                   |-> irq_i === 1'b1)
  else
    tb_error($sformatf(
             "irq_o low while IRQ_STATUS has 0x%0h pending under IRQ_ENABLE 0x%0h",
             pending_mirror,
             enable_mirror
             ));

  // Interrupt equal to IRQ_STATUS & IRQ_ENABLE in the cycle IRQ_STATUS is read
  assert property (status_read && mirror_valid
                   |-> irq_i === ((prdata_i[Causes-1:0] & enable_mirror) != '0))
  else
    tb_error($sformatf(
             "irq_o %b while IRQ_STATUS reads 0x%0h under IRQ_ENABLE 0x%0h",
             irq_i,
             prdata_i[Causes-1:0],
             enable_mirror
             ));

  // Count rising edges out of reset
  initial rises_o = 0;

  always @(posedge clk_i) begin
    irq_before <= irq_i === 1'b1;
    if (operating && irq_i === 1'b1 && !irq_before) rises_o <= rises_o + 1;
  end

endmodule
