// Read ID free list and client quotas

module gna_mem_id_pool
  import gna_pkg::*;
#(
    parameter  int unsigned Ids          = NumReadIds,
    parameter  int unsigned NumClients   = 4,
    localparam int unsigned IdWidth      = $clog2(Ids),
    localparam int unsigned IdCountWidth = $clog2(Ids + 1),
    localparam int unsigned ClientWidth  = $clog2(NumClients)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic [  NumClients-1:0][MemQuotaWidth-1:0] quota_i,
    input  logic                                       alloc_i,
    input  logic [ ClientWidth-1:0]                    alloc_client_i,
    output logic                                       avail_o,
    output logic [     IdWidth-1:0]                    alloc_id_o,
    input  logic                                       release_i,
    input  logic [     IdWidth-1:0]                    release_id_i,
    input  logic [ ClientWidth-1:0]                    release_client_i,
    output logic [  NumClients-1:0]                    quota_ok_o,
    output logic [IdCountWidth-1:0]                    outstanding_o
);

  logic [IdCountWidth-1:0] fresh_q;
  logic [IdCountWidth-1:0] outstanding_q;
  logic [IdCountWidth-1:0] client_count_q[NumClients];
  logic [IdCountWidth-1:0] quota_q[NumClients];
  logic [MemQuotaWidth-1:0] quota_cfg[NumClients];
  logic [IdWidth-1:0] free_head;
  logic fresh_left;
  logic free_empty;
  logic unused_free_full;
  logic [IdCountWidth-1:0] unused_free_count;

  // Hand out every ID once after reset, then recycle released ones
  assign fresh_left = (fresh_q != IdCountWidth'(Ids));
  assign avail_o = fresh_left || !free_empty;
  assign alloc_id_o = fresh_left ? fresh_q[IdWidth-1:0] : free_head;

  gna_fifo #(
      .Width(IdWidth),
      .Depth(Ids)
  ) u_free (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (release_i),
      .wdata_i(release_id_i),
      .full_o (unused_free_full),
      .pop_i  (alloc_i && !fresh_left),
      .rdata_o(free_head),
      .empty_o(free_empty),
      .count_o(unused_free_count)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (alloc_i && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // Count IDs in flight
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (alloc_i && !release_i) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (release_i && !alloc_i) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  assign outstanding_o = outstanding_q;

  // Clamp the programmed quotas to 1..Ids
  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      quota_cfg[c] = quota_i[c];
      if (quota_cfg[c] == '0) begin
        quota_cfg[c] = MemQuotaWidth'(1);
      end else if (quota_cfg[c] > MemQuotaWidth'(Ids)) begin
        quota_cfg[c] = MemQuotaWidth'(Ids);
      end
    end
  end

  // Count IDs per client against its quota
  for (genvar c = 0; c < NumClients; c++) begin : g_client
    logic take;
    logic give;

    assign take = alloc_i && (alloc_client_i == ClientWidth'(c));
    assign give = release_i && (release_client_i == ClientWidth'(c));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        quota_q[c] <= IdCountWidth'(1);
        client_count_q[c] <= '0;
      end else begin
        quota_q[c] <= IdCountWidth'(quota_cfg[c]);
        if (take && !give) begin
          client_count_q[c] <= client_count_q[c] + 1'b1;
        end else if (give && !take) begin
          client_count_q[c] <= client_count_q[c] - 1'b1;
        end
      end
    end

    assign quota_ok_o[c] = (client_count_q[c] < quota_q[c]);
  end

endmodule
