// Read ID free list and client quotas

module gna_mem_id_pool
  import gna_pkg::*;
#(
    parameter  int unsigned Ids          = NumReadIds,
    localparam int unsigned IdWidth      = $clog2(Ids),
    localparam int unsigned IdCountWidth = $clog2(Ids + 1),
    localparam int unsigned NumClients   = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  mem_cfg_t                      mem_cfg_i,
    input  logic                          alloc_i,
    input  rd_client_e                    alloc_client_i,
    output logic                          avail_o,
    output logic       [     IdWidth-1:0] alloc_id_o,
    input  logic                          release_i,
    input  logic       [     IdWidth-1:0] release_id_i,
    input  rd_client_e                    release_client_i,
    output logic       [  NumClients-1:0] quota_ok_o,
    output logic       [IdCountWidth-1:0] outstanding_o
);

  logic [IdCountWidth-1:0] fresh_q;
  logic [IdCountWidth-1:0] outstanding_q;
  logic [IdCountWidth-1:0] client_count_q[NumClients];
  logic [IdCountWidth-1:0] quota_q[NumClients];
  logic [6:0] quota_cfg[NumClients];
  logic [IdWidth-1:0] free_head;
  logic fresh_left;
  logic free_empty;
  logic unused_free_full;
  logic [IdCountWidth-1:0] unused_free_count;
  logic [4*8-1:0] unused_shares;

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

  assign unused_shares = {
    mem_cfg_i.share_edge, mem_cfg_i.share_gather, mem_cfg_i.share_weight, mem_cfg_i.share_write
  };

  // Clamp the programmed quotas to 1..Ids
  always_comb begin
    quota_cfg[RD_DESC]   = 7'(Ids);
    quota_cfg[RD_EDGE]   = mem_cfg_i.quota_edge;
    quota_cfg[RD_GATHER] = mem_cfg_i.quota_gather;
    quota_cfg[RD_WEIGHT] = mem_cfg_i.quota_weight;
    for (int c = 0; c < NumClients; c++) begin
      if (quota_cfg[c] == '0) begin
        quota_cfg[c] = 7'd1;
      end else if (quota_cfg[c] > 7'(Ids)) begin
        quota_cfg[c] = 7'(Ids);
      end
    end
  end

  // Count IDs per client against its quota
  for (genvar c = 0; c < NumClients; c++) begin : g_client
    logic take;
    logic give;

    assign take = alloc_i && (alloc_client_i == rd_client_e'(c));
    assign give = release_i && (release_client_i == rd_client_e'(c));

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
