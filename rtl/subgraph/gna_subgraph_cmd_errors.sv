// Subgraph first-error capture

module gna_subgraph_cmd_errors
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
  import gna_subgraph_regs_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             start_i,
    input  logic             busy_i,
    input  logic      [15:0] index_i,
    input  addr_t            desc_addr_i,
    // AXI error responses reported by the memory interface
    input  logic             mem_err_valid_i,
    input  err_code_e        mem_err_code_i,
    input  client_e          mem_err_client_i,
    input  addr_t            mem_err_addr_i,
    // Hop bits of the failing read's tag
    input  hop_t             mem_err_tag_hop_i,
    // The write unit's failing burst and its hop
    input  logic             write_error_i,
    input  hop_t             write_error_hop_i,
    input  logic             status_failed_i,
    input  addr_t            status_addr_i,
    // First data error of the batch
    input  logic             data_err_valid_i,
    input  logic      [ 3:0] data_err_code_i,
    input  logic      [ 2:0] data_err_client_i,
    input  hop_t             data_err_hop_i,
    input  addr_t            data_err_addr_i,
    input  logic             invalid_i,
    input  logic             abort_i,
    output logic             abort_pending_o,
    output logic             valid_o,
    output logic      [ 3:0] code_o,
    output logic      [ 2:0] client_o,
    output hop_t             hop_o,
    output addr_t            addr_o,
    output logic      [15:0] index_o,
    output logic             shown_o
);

  logic err_seen;
  logic err_seen_mem;
  logic [3:0] err_seen_code;
  logic [2:0] err_seen_client;
  hop_t err_seen_hop;
  addr_t err_seen_addr;
  hop_t write_hop_q;
  hop_t mem_err_hop;

  // Keep the hop of the batch's first failing burst. gna_mem reports write
  // errors in order and a cycle or more after the write unit does, so a later
  // failing burst must not replace it.
  logic write_taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      write_taken_q <= 1'b0;
      write_hop_q   <= '0;
    end else if (write_error_i && !write_taken_q) begin
      write_taken_q <= 1'b1;
      write_hop_q   <= write_error_hop_i;
    end
  end

  // Hop of a failing read from its tag, of a failing output write from the
  // write unit
  always_comb begin
    unique case (mem_err_client_i)
      CLIENT_EDGE, CLIENT_GATHER: mem_err_hop = mem_err_tag_hop_i;
      CLIENT_WRITE: mem_err_hop = write_taken_q ? write_hop_q : write_error_hop_i;
      default: mem_err_hop = '0;
    endcase
  end

  // Take the lowest code of a cycle. An abort reaches the error registers
  // through the delay of u_error, which takes memory errors in that time.
  always_comb begin
    err_seen = 1'b1;
    err_seen_mem = 1'b0;
    err_seen_code = ErrAbort;
    err_seen_client = SgClientHost;
    err_seen_hop = '0;
    err_seen_addr = desc_addr_i;
    if (mem_err_valid_i && busy_i) begin
      err_seen_mem = 1'b1;
      err_seen_code = mem_err_code_i;
      err_seen_client = mem_err_client_i;
      err_seen_hop = mem_err_hop;
      err_seen_addr = mem_err_addr_i;
    end else if (status_failed_i) begin
      err_seen_code   = ErrWriteSlverr;
      err_seen_client = SgClientStatus;
      err_seen_addr   = status_addr_i;
    end else if (data_err_valid_i && (data_err_code_i < ErrDescriptor)) begin
      err_seen_code = data_err_code_i;
      err_seen_client = data_err_client_i;
      err_seen_hop = data_err_hop_i;
      err_seen_addr = data_err_addr_i;
    end else if (invalid_i) begin
      err_seen_code   = ErrDescriptor;
      err_seen_client = SgClientCmd;
    end else if (abort_i) begin
      err_seen = 1'b0;
    end else if (data_err_valid_i) begin
      err_seen_code = data_err_code_i;
      err_seen_client = data_err_client_i;
      err_seen_hop = data_err_hop_i;
      err_seen_addr = data_err_addr_i;
    end else begin
      err_seen = 1'b0;
    end
  end

  // Keep the first
  gna_cmd_error #(
      .AbortCode  (ErrAbort),
      .AbortClient(SgClientHost)
  ) u_error (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .capture_i      (err_seen),
      .mem_error_i    (err_seen_mem),
      .code_i         (err_seen_code),
      .client_i       (err_seen_client),
      .hop_i          (err_seen_hop),
      .addr_i         (err_seen_addr),
      .index_i        (index_i),
      .abort_i        (abort_i),
      .abort_addr_i   (desc_addr_i),
      .busy_i         (busy_i),
      .abort_pending_o(abort_pending_o),
      .valid_o        (valid_o),
      .code_o         (code_o),
      .client_o       (client_o),
      .hop_o          (hop_o),
      .addr_o         (addr_o),
      .index_o        (index_o),
      .shown_o        (shown_o)
  );

endmodule
