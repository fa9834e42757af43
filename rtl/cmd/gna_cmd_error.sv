// First error of a job or batch

module gna_cmd_error
  import gna_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    // An error is seen this cycle; only the first is kept
    input  logic         capture_i,
    input  logic  [ 3:0] code_i,
    input  logic  [ 2:0] client_i,
    input  logic  [ 1:0] hop_i,
    input  addr_t        addr_i,
    input  logic  [15:0] index_i,
    output logic         valid_o,
    output logic  [ 3:0] code_o,
    output logic  [ 2:0] client_o,
    output logic  [ 1:0] hop_o,
    output addr_t        addr_o,
    output logic  [15:0] index_o
);

  logic         valid_q;
  logic  [ 3:0] code_q;
  logic  [ 2:0] client_q;
  logic  [ 1:0] hop_q;
  addr_t        addr_q;
  logic  [15:0] index_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      valid_q  <= 1'b0;
      code_q   <= '0;
      client_q <= '0;
      hop_q    <= '0;
      addr_q   <= '0;
      index_q  <= '0;
    end else if (!valid_q && capture_i) begin
      valid_q  <= 1'b1;
      code_q   <= code_i;
      client_q <= client_i;
      hop_q    <= hop_i;
      addr_q   <= addr_i;
      index_q  <= index_i;
    end
  end

  assign valid_o  = valid_q;
  assign code_o   = code_q;
  assign client_o = client_q;
  assign hop_o    = hop_q;
  assign addr_o   = addr_q;
  assign index_o  = index_q;

endmodule
