// Reset synchronizer wrapper

module gna_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  // Assertion and release both pass through the chain
  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[Stages-2:0], rst_ni};
  end

  assign rst_no = sync_q[Stages-1];

endmodule
