// Tile opening and open tile queue

module gna_sched_tile
  import gna_pkg::*;
#(
    parameter int unsigned TileDepth = 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    // Pass settings
    input  logic                    pass_start_i,
    input  vertex_t                 first_i,
    input  vertex_t                 count_i,
    input  logic    [TileWidth-1:0] tile_vertices_i,
    // Tile open toward the buffer coordinator
    output logic                    open_valid_o,
    input  logic                    open_ready_i,
    output vertex_t                 open_first_o,
    output logic    [TileWidth-1:0] open_vertices_o,
    input  logic                    open_bank_i,
    // Open tile at the head of the queue
    output logic                    head_valid_o,
    output logic                    head_bank_o,
    output logic    [TileWidth-1:0] head_vertices_o,
    input  logic                    head_pop_i,
    output logic                    pending_o
);

  localparam int unsigned EntryWidth = 1 + TileWidth;
  localparam int unsigned CountWidth = $clog2(TileDepth + 1);

  vertex_t remaining_q;
  vertex_t first_q;
  logic size_valid_q;
  logic [TileWidth-1:0] size_q;
  logic open_fire;
  logic queue_full;
  logic queue_empty;
  // Only the full and empty flags of the tile queue are needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CountWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EntryWidth-1:0] queue_rdata;

  // Open tiles ahead of the records, one per free queue entry
  assign open_valid_o = !flush_i && size_valid_q && (remaining_q != '0) && !queue_full;
  assign open_first_o = first_q;
  assign open_vertices_o = size_q;
  assign open_fire = open_valid_o && open_ready_i;

  // Size the next tile one cycle after the remaining count settles
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      size_valid_q <= 1'b0;
    end else begin
      size_valid_q <= !pass_start_i && !open_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!size_valid_q) begin
      size_q <= (remaining_q < vertex_t'(tile_vertices_i)) ? TileWidth'(remaining_q)
                                                           : tile_vertices_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      remaining_q <= '0;
      first_q <= '0;
    end else if (pass_start_i) begin
      remaining_q <= count_i;
      first_q <= first_i;
    end else if (open_fire) begin
      remaining_q <= remaining_q - vertex_t'(open_vertices_o);
      first_q <= first_q + vertex_t'(open_vertices_o);
    end
  end

  gna_fifo #(
      .Width(EntryWidth),
      .Depth(TileDepth)
  ) u_tile_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (open_fire),
      .wdata_i({open_bank_i, open_vertices_o}),
      .full_o (queue_full),
      .pop_i  (head_pop_i),
      .rdata_o(queue_rdata),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  assign head_valid_o = !queue_empty;
  assign {head_bank_o, head_vertices_o} = queue_rdata;
  assign pending_o = (remaining_q != '0) || !queue_empty;

endmodule
