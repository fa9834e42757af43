// Read ID context table and response routing

module gna_mem_rd_ctx
  import gna_pkg::*;
#(
    parameter  int unsigned NumClients  = 4,
    localparam int unsigned LineWidth   = AddrWidth - $clog2(BeatBytes),
    localparam int unsigned ClientWidth = $clog2(NumClients)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           stop_i,
    input  logic                           alloc_i,
    input  logic      [    AxiIdWidth-1:0] alloc_id_i,
    input  logic      [   ClientWidth-1:0] alloc_client_i,
    input  read_tag_t                      alloc_tag_i,
    input  logic      [BeatIndexWidth-1:0] alloc_start_i,
    input  logic      [     LineWidth-1:0] alloc_line_i,
    input  logic      [    AxiIdWidth-1:0] rid_i,
    input  beat_t                          rdata_i,
    input  logic      [               1:0] rresp_i,
    input  logic                           rlast_i,
    input  logic                           rvalid_i,
    output logic                           rready_o,
    output logic                           release_o,
    output logic      [    AxiIdWidth-1:0] release_id_o,
    output logic      [   ClientWidth-1:0] release_client_o,
    output logic      [    NumClients-1:0] rsp_valid_o,
    output beat_t                          rsp_data_o,
    output read_tag_t                      rsp_tag_o,
    output logic      [BeatIndexWidth-1:0] rsp_beat_o,
    output logic                           rsp_err_o,
    output logic                           err_valid_o,
    output err_code_e                      err_code_o,
    output client_e                        err_client_o,
    output addr_t                          err_addr_o,
    output logic                           perf_valid_o,
    output logic      [   ClientWidth-1:0] perf_client_o,
    output logic                           busy_o
);

  localparam int unsigned CtxWidth = ReadTagWidth + BeatIndexWidth + LineWidth;

  typedef struct packed {
    read_tag_t                 tag;
    logic [BeatIndexWidth-1:0] start;
    logic [LineWidth-1:0]      line;
  } ctx_t;

  ctx_t alloc_ctx;
  logic alloc_valid_q;
  logic [AxiIdWidth-1:0] alloc_id_q;
  logic [ClientWidth-1:0] alloc_client_q;
  ctx_t ctx;
  logic [ClientWidth-1:0] client_q[NumReadIds];
  logic [BeatIndexWidth-1:0] seen_q[NumReadIds];

  logic beat_valid_q;
  logic [AxiIdWidth-1:0] beat_id_q;
  beat_t beat_data_q;
  logic [1:0] beat_resp_q;
  logic beat_last_q;

  logic route_valid_q;
  logic [ClientWidth-1:0] route_client_q;
  logic [BeatIndexWidth-1:0] route_seen_q;
  beat_t route_data_q;
  logic [1:0] route_resp_q;
  logic route_error;

  // Keep RREADY high out of reset because clients reserve room for every beat
  assign rready_o = rst_ni;

  // Capture R beats
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= rvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rvalid_i) begin
      beat_id_q   <= rid_i;
      beat_data_q <= rdata_i;
      beat_resp_q <= rresp_i;
      beat_last_q <= rlast_i;
    end
  end

  // Store the context of each issued burst
  // Store the context a cycle after the grant, which is still before the
  // first beat of the burst can reach the table, to keep ARREADY off the
  // table enables
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
    end else begin
      alloc_valid_q <= alloc_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      alloc_id_q <= alloc_id_i;
      alloc_client_q <= alloc_client_i;
      alloc_ctx.tag <= alloc_tag_i;
      alloc_ctx.start <= alloc_start_i;
      alloc_ctx.line <= alloc_line_i;
    end
  end

  gna_ram_1r1w #(
      .Depth(NumReadIds),
      .Width(CtxWidth)
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .we_i   (alloc_valid_q),
      .waddr_i(alloc_id_q),
      .wdata_i(alloc_ctx),
      .re_i   (beat_valid_q),
      .raddr_i(beat_id_q),
      .rdata_o(ctx)
  );

  // Count beats per ID and retire the ID on RLAST
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumReadIds; i++) begin
        client_q[i] <= '0;
        seen_q[i]   <= '0;
      end
    end else begin
      if (alloc_valid_q) begin
        client_q[alloc_id_q] <= alloc_client_q;
        seen_q[alloc_id_q]   <= '0;
      end
      if (beat_valid_q) begin
        seen_q[beat_id_q] <= seen_q[beat_id_q] + 1'b1;
      end
    end
  end

  assign release_o = beat_valid_q && beat_last_q;
  assign release_id_o = beat_id_q;
  assign release_client_o = client_q[beat_id_q];

  // Wait for the context read
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      route_valid_q <= 1'b0;
    end else begin
      route_valid_q <= beat_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      route_client_q <= client_q[beat_id_q];
      route_seen_q   <= seen_q[beat_id_q];
      route_data_q   <= beat_data_q;
      route_resp_q   <= beat_resp_q;
    end
  end

  assign route_error = route_resp_q[1];

  // Route the beat to its client, or drop it during stop
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_o  <= '0;
      err_valid_o  <= 1'b0;
      perf_valid_o <= 1'b0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        rsp_valid_o[c] <= route_valid_q && !stop_i && (route_client_q == ClientWidth'(c));
      end
      err_valid_o  <= route_valid_q && route_error;
      perf_valid_o <= route_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (route_valid_q) begin
      rsp_data_o <= route_data_q;
      rsp_tag_o <= ctx.tag;
      rsp_beat_o <= ctx.start + route_seen_q;
      rsp_err_o <= route_error;
      perf_client_o <= route_client_q;
      err_code_o <= route_resp_q[0] ? ERR_RD_DECERR : ERR_RD_SLVERR;
      err_client_o <= client_e'($bits(client_e)'(route_client_q));
      err_addr_o <= {ctx.line + LineWidth'(route_seen_q), {$clog2(BeatBytes) {1'b0}}};
    end
  end

  assign busy_o = beat_valid_q || route_valid_q || (|rsp_valid_o);

endmodule
