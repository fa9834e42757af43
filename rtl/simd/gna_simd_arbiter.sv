// Round-robin arbiter holding a source for a whole segment

module gna_simd_arbiter #(
    parameter int unsigned Sources = 5
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               accept_i,
    input  logic [Sources-1:0] req_i,
    input  logic [Sources-1:0] last_i,
    output logic [Sources-1:0] grant_o,
    output logic               valid_o,
    output logic [Sources-1:0] ack_o
);

  logic               locked_q;
  logic [Sources-1:0] owner_q;
  logic [Sources-1:0] later;
  logic [Sources-1:0] pick;
  logic               take;

  // Pick the lowest requester above the previous owner, else the lowest one
  assign later = req_i & ~((owner_q << 1) - 1'b1);
  assign pick  = (later != '0) ? (later & (~later + 1'b1)) : (req_i & (~req_i + 1'b1));

  assign grant_o = locked_q ? owner_q : pick;
  assign valid_o = (grant_o & req_i) != '0;
  assign take    = accept_i && valid_o;
  assign ack_o   = take ? grant_o : '0;

  // Hold the owner until its last item is taken
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      locked_q <= 1'b0;
      owner_q  <= '0;
    end else if (take) begin
      locked_q <= (grant_o & last_i) == '0;
      owner_q  <= grant_o;
    end
  end

endmodule
