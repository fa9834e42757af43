// First error of a job or batch

module gna_cmd_error
  import gna_pkg::*;
#(
    parameter logic [3:0] AbortCode   = 4'(ERR_ABORT),
    parameter logic [2:0] AbortClient = 3'(CLIENT_HOST)
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    // An error other than an abort is seen this cycle; only the first is kept
    input  logic         capture_i,
    input  logic         mem_error_i,
    input  logic  [ 3:0] code_i,
    input  logic  [ 2:0] client_i,
    input  logic  [ 1:0] hop_i,
    input  addr_t        addr_i,
    input  logic  [15:0] index_i,
    // An ABORT acts this cycle
    input  logic         abort_i,
    input  addr_t        abort_addr_i,
    // The job or batch holds the ring
    input  logic         busy_i,
    output logic         abort_pending_o,
    // The kept error, for the status record and the ring
    output logic         valid_o,
    output logic  [ 3:0] code_o,
    output logic  [ 2:0] client_o,
    output logic  [ 1:0] hop_o,
    output addr_t        addr_o,
    output logic  [15:0] index_o,
    // STATUS.ERROR and the error registers: set once the job or batch that
    // took the error has ended
    output logic         shown_o
);

  logic         valid_q;
  logic  [ 3:0] code_q;
  logic  [ 2:0] client_q;
  logic  [ 1:0] hop_q;
  addr_t        addr_q;
  logic  [15:0] index_q;

  // Hold the abort back by the latency of gna_mem's error reports, so that an
  // error response taken at the AXI ports up to the ABORT's access phase still
  // comes first. Only memory errors are taken in that time, since any other
  // error that arrives then follows the stop.
  logic [MemErrLatency-1:0] abort_trail_q;
  logic abort_due;
  logic abort_pending;
  logic take;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      abort_trail_q <= '0;
    end else begin
      abort_trail_q <= (abort_trail_q << 1) | MemErrLatency'(abort_i && !valid_q);
    end
  end

  assign abort_due = abort_trail_q[MemErrLatency-1];
  assign abort_pending = |abort_trail_q;
  assign take = capture_i && (mem_error_i || !abort_pending);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      valid_q  <= 1'b0;
      code_q   <= '0;
      client_q <= '0;
      hop_q    <= '0;
      addr_q   <= '0;
      index_q  <= '0;
    end else if (!valid_q && take) begin
      valid_q  <= 1'b1;
      code_q   <= code_i;
      client_q <= client_i;
      hop_q    <= hop_i;
      addr_q   <= addr_i;
      index_q  <= index_i;
    end else if (!valid_q && abort_due) begin
      valid_q  <= 1'b1;
      code_q   <= AbortCode;
      client_q <= AbortClient;
      hop_q    <= '0;
      addr_q   <= abort_addr_i;
      index_q  <= index_i;
    end
  end

  // Show the error to the host only once the job or batch has ended, with every
  // read and write complete, the status record written and the ring halted. The
  // halted ring starts nothing until the error is cleared, so it stays shown.
  assign shown_o = valid_q && !busy_i;

  assign abort_pending_o = abort_pending && !valid_q;
  assign valid_o  = valid_q;
  assign code_o   = code_q;
  assign client_o = client_q;
  assign hop_o    = hop_q;
  assign addr_o   = addr_q;
  assign index_o  = index_q;

endmodule
