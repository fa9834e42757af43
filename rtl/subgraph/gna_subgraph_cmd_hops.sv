// Subgraph hop sequencing and data errors

module gna_subgraph_cmd_hops
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
  import gna_subgraph_regs_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   start_i,
    input  logic                                   stop_i,
    input  batch_config_t                          cfg_i,
           gna_sg_local_if.dst                     result,
    input  vertex_count_t                          local_count_i,
    // Safety net of the write unit, reported as an edge capacity error
    input  logic                                   write_edge_error_i,
    output logic               [        2:0]       hops_done_o,
    output vertex_count_t      [  MaxHops:0]       hop_ids_o,
    output logic                                   finish_o,
    // Sampled edges of hops 1 to 3 in this batch
    output logic               [MaxHops-1:0][19:0] edges_o,
    // First data error of the batch, one cycle after its item
    output logic                                   error_valid_o,
    output logic               [        3:0]       error_code_o,
    output logic               [        2:0]       error_client_o,
    output hop_t                                   error_hop_o,
    output addr_t                                  error_addr_o,
    // An item with an edge capacity error was presented in this batch
    output logic                                   edge_cap_seen_o
);

  localparam int unsigned OffsetWidth = PositionWidth + 2;

  // Rows left in the current hop
  logic [2:0] hops_done_q;
  vertex_count_t [MaxHops:0] hop_ids_q;
  vertex_count_t rows_left_q;
  logic finish_q;
  logic row_end;
  logic hop_end;
  vertex_count_t next_count;

  assign row_end = result.valid && result.row_last && !stop_i;
  assign hop_end = row_end && (rows_left_q == vertex_count_t'(1));
  assign next_count = local_count_i + vertex_count_t'(result.valid && result.fresh);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hops_done_q <= '0;
      hop_ids_q <= '0;
      rows_left_q <= '0;
      finish_q <= 1'b0;
    end else if (start_i) begin
      hops_done_q <= '0;
      hop_ids_q <= '0;
      rows_left_q <= vertex_count_t'(cfg_i.seed_count);
      finish_q <= 1'b0;
    end else begin
      finish_q <= 1'b0;
      if (hop_end && (hops_done_q <= 3'(cfg_i.hops))) begin
        hops_done_q <= hops_done_q + 3'd1;
        hop_ids_q[hops_done_q[HopWidth-1:0]] <= next_count;
        rows_left_q <= next_count;
        finish_q <= (hops_done_q == 3'(cfg_i.hops));
      end else if (row_end && (rows_left_q != '0)) begin
        rows_left_q <= rows_left_q - vertex_count_t'(1);
      end
    end
  end

  assign hops_done_o = hops_done_q;
  assign hop_ids_o = hop_ids_q;
  assign finish_o = finish_q;

  // Sampled edges per hop
  logic edge_item;
  logic [MaxHops-1:0][19:0] edges_q;

  assign edge_item = result.valid && result.has_key && (result.status == LookupOk)
      && (result.data_err == DataOk) && (result.hop != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      edges_q <= '0;
    end else begin
      for (int unsigned hop = 0; hop < MaxHops; hop++) begin
        if (edge_item && (result.hop == hop_t'(hop + 1))) begin
          edges_q[hop] <= edges_q[hop] + 20'd1;
        end
      end
    end
  end

  assign edges_o = edges_q;

  // Code of the item's error, the lower of the table's and the data's
  logic [3:0] table_code;
  logic [3:0] data_code;
  logic [3:0] item_code;

  always_comb begin
    unique case (result.status)
      LookupVertexCapacity: table_code = ErrVertexCapacity;
      LookupOverflow: table_code = ErrTableOverflow;
      default: table_code = ErrNone;
    endcase
    unique case (result.data_err)
      DataRange: data_code = ErrIndexRange;
      DataRowPtr: data_code = ErrRowPointer;
      DataEdgeCap: data_code = ErrEdgeCapacity;
      default: data_code = ErrNone;
    endcase
    if (table_code == ErrNone) begin
      item_code = data_code;
    end else if ((data_code != ErrNone) && (data_code < table_code)) begin
      item_code = data_code;
    end else begin
      item_code = table_code;
    end
  end

  // Base and offset of the error address
  logic item_error;
  logic edge_net;
  logic [2:0] found_client;
  hop_t found_hop;
  hop_t net_hop;
  hop_t cap_hop;
  addr_t found_base;
  logic [OffsetWidth-1:0] found_offset;
  logic [OffsetWidth-1:0] position_offset;
  addr_t entry_base;

  assign item_error = result.valid && (item_code != ErrNone);
  assign edge_net = write_edge_error_i && !item_error;
  assign net_hop = (hops_done_q == '0) ? hop_t'(1)
      : (hops_done_q > 3'(cfg_i.hops)) ? cfg_i.hops : hops_done_q[HopWidth-1:0];
  assign found_hop = edge_net ? net_hop : result.hop;
  assign cap_hop = (found_hop == '0) ? hop_t'(0) : found_hop - hop_t'(1);

  // Output column indices and capacity of the hop that ran out of edges
  addr_t cap_addr;
  logic [EdgeCountWidth-1:0] cap_edges;

  always_comb begin
    unique case (cap_hop)
      2'd1: begin
        cap_addr  = cfg_i.hop[1].col_idx_addr;
        cap_edges = cfg_i.hop[1].edge_capacity;
      end
      2'd2: begin
        cap_addr  = cfg_i.hop[2].col_idx_addr;
        cap_edges = cfg_i.hop[2].edge_capacity;
      end
      default: begin
        cap_addr  = cfg_i.hop[0].col_idx_addr;
        cap_edges = cfg_i.hop[0].edge_capacity;
      end
    endcase
  end

  assign position_offset = {result.position, 2'b00};
  assign entry_base = (result.hop == '0) ? cfg_i.seed_list_addr : cfg_i.col_idx_addr;

  always_comb begin
    found_client = SgClientTable;
    found_base   = entry_base;
    found_offset = position_offset;
    if (edge_net || (item_code == ErrEdgeCapacity)) begin
      found_base   = cap_addr;
      found_offset = OffsetWidth'({cap_edges, 2'b00});
    end else if (item_code == ErrVertexCapacity) begin
      found_base   = cfg_i.vertex_list_addr;
      found_offset = OffsetWidth'({cfg_i.vertex_capacity, 2'b00});
    end else if (item_code == ErrRowPointer) begin
      found_client = SgClientWalk;
      found_base   = cfg_i.row_ptr_addr;
    end else if (item_code == ErrIndexRange) begin
      found_client = (result.hop == '0) ? SgClientWalk : SgClientFetch;
    end
  end

  // Keep the first data error of the batch
  logic taken_q;
  logic found_q;
  logic [3:0] code_q;
  logic [2:0] client_q;
  hop_t hop_q;
  addr_t base_q;
  logic [OffsetWidth-1:0] offset_q;
  logic found;
  logic edge_cap_seen_q;

  assign found = (item_error || write_edge_error_i) && !taken_q && !start_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      taken_q <= 1'b0;
      found_q <= 1'b0;
      edge_cap_seen_q <= 1'b0;
    end else begin
      found_q <= found;
      if (found) begin
        taken_q <= 1'b1;
      end
      if (result.valid && (result.data_err == DataEdgeCap)) begin
        edge_cap_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (found) begin
      code_q <= edge_net ? ErrEdgeCapacity : item_code;
      client_q <= found_client;
      hop_q <= found_hop;
      base_q <= found_base;
      offset_q <= found_offset;
    end
  end

  assign error_valid_o = found_q;
  assign error_code_o = code_q;
  assign error_client_o = client_q;
  assign error_hop_o = hop_q;
  assign error_addr_o = base_q + AddrWidth'(offset_q);
  assign edge_cap_seen_o = edge_cap_seen_q;

  logic unused_result;
  assign unused_result = ^{result.key, result.local_id, result.weight};

endmodule
