// Coordinator properties for the proof

module gna_abc_props
  import gna_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic [AbcBanks-1:0][                 1:0] state_q,
    input logic [AbcBanks-1:0][BlocksPerSegment-1:0] bank_write,
    input logic [AbcBanks-1:0][BlocksPerSegment-1:0] bank_read
);

  localparam logic [1:0] Filling = 2'd1;
  localparam logic [1:0] Draining = 2'd3;

  // No bank is written while it is read, and only in its own state
  for (genvar bank = 0; bank < AbcBanks; bank++) begin : g_bank
    write_not_read :
    assert property (@(posedge clk_i) !(|bank_write[bank] && |bank_read[bank]));

    write_only_filling :
    assert property (@(posedge clk_i) !(|bank_write[bank]) || (state_q[bank] == Filling));

    read_only_draining :
    assert property (@(posedge clk_i) !(|bank_read[bank]) || (state_q[bank] == Draining));
  end

  single_draining :
  assert property (@(posedge clk_i) !rst_ni || !(state_q[0] == Draining && state_q[1] == Draining));

endmodule

bind gna_abc gna_abc_props u_abc_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .state_q   (state_q),
    .bank_write(bank_write),
    .bank_read (bank_read)
);
