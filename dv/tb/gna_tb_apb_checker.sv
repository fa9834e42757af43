// APB4 completer checker

module gna_tb_apb_checker
  import gna_pkg::ApbAddrWidth;
  import gna_pkg::ApbDataWidth;
  import gna_tb_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic [ApbDataWidth-1:0] pwdata_i,
    input logic                    pready_i,
    input logic [ApbDataWidth-1:0] prdata_i,
    input logic                    pslverr_i
);

  // Pin samples of the last three edges
  logic [2:0] reset_history;

  // Begin neither in reset nor operating, which holds until three pin samples are in
  initial reset_history = 3'b011;

  always @(posedge clk_i) reset_history <= {reset_history[1:0], rst_ni};

  // The block enters reset with the pin and leaves it two edges late
  logic in_reset;
  logic operating;

  assign in_reset  = reset_history[2:1] === 2'b00;
  assign operating = reset_history === 3'b111 && rst_ni === 1'b1;

  default clocking @(posedge clk_i);
  endclocking

  logic access;
  logic completion_known;
  logic [ApbAddrWidth+ApbDataWidth:0] request;

  assign access = operating && psel_i && penable_i;
  assign completion_known = !$isunknown(pslverr_i) && (pwrite_i || !$isunknown(prdata_i));
  assign request = {pwrite_i, paddr_i, pwdata_i};

  // Completer quiet in reset
  assert property (in_reset |-> !pready_i)
  else tb_error("APB pready high while the block is in reset");

  // Every access completes in its first access cycle
  assert property (access |-> pready_i)
  else tb_error($sformatf("APB access to 0x%03h not completed in its first cycle", paddr_i));

  // Completion fields known when taken
  assert property (access && pready_i |-> completion_known)
  else tb_error($sformatf("APB completion of 0x%03h has unknown prdata or pslverr", paddr_i));

  // Read data held while an access phase is stretched
  assert property (access && !pready_i && !pwrite_i |=> $stable(prdata_i) || pready_i)
  else tb_error("APB prdata changed during a stretched access phase");

  // Host raises PENABLE only inside a transfer
  assert property (operating && penable_i |-> psel_i)
  else tb_error("APB penable high without psel");

  // Host follows setup with access and holds its fields
  assert property (operating && psel_i && !penable_i |=> psel_i && penable_i && $stable(request))
  else tb_error("APB host broke the setup to access sequence");

endmodule
