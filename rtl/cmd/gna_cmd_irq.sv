// Interrupt status and enable

module gna_cmd_irq
  import gna_pkg::*;
#(
    parameter logic [ApbAddrWidth-1:0] StatusOffset = 12'h00C,
    parameter logic [ApbAddrWidth-1:0] EnableOffset = 12'h010
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    write_i,
    input  logic [ApbAddrWidth-1:0] addr_i,
    input  logic [             1:0] wdata_i,
    // One cycle: the batch or job ended, without or with an error
    input  logic                    done_i,
    input  logic                    error_i,
    output logic [             1:0] status_o,
    output logic [             1:0] status_next_o,
    output logic [             1:0] enable_o,
    output logic                    irq_o
);

  logic [1:0] status_q;
  logic [1:0] status_d;
  logic [1:0] enable_q;

  // Clear by writing one; a cause in the same cycle wins
  always_comb begin
    status_d = status_q;
    if (write_i && (addr_i == StatusOffset)) begin
      status_d = status_q & ~wdata_i;
    end
    if (done_i) begin
      status_d[0] = 1'b1;
    end
    if (error_i) begin
      status_d[1] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      status_q <= '0;
      enable_q <= '0;
    end else begin
      if (write_i && (addr_i == EnableOffset)) begin
        enable_q <= wdata_i;
      end
      status_q <= status_d;
    end
  end

  assign status_o = status_q;
  assign status_next_o = status_d;
  assign enable_o = enable_q;
  assign irq_o = rst_ni && |(status_q & enable_q);

endmodule
