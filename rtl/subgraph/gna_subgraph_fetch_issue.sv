// Subgraph fetch read issue and returns

module gna_subgraph_fetch_issue
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
#(
    localparam int unsigned Streams = 2,
    localparam int unsigned LineWidth = AddrWidth - $clog2(BeatBytes),
    localparam int unsigned SlotWidth = 5,
    localparam int unsigned EntryIndexWidth = $clog2(MaxFanout),
    localparam int unsigned BurstBeatsWidth = 2,
    localparam int unsigned Blocks = 48,
    localparam int unsigned BlockWidth = $clog2(Blocks),
    localparam int unsigned TableDepth = 2 ** BlockWidth
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 clear_i,
    // Bursts from the planner
    input  logic            [  Streams-1:0]                      burst_valid_i,
    output logic            [  Streams-1:0]                      burst_full_o,
    input  logic            [  Streams-1:0][      LineWidth-1:0] burst_line_i,
    input  logic            [  Streams-1:0][BurstBeatsWidth-1:0] burst_beats_m1_i,
    input  logic            [  Streams-1:0][EntryIndexWidth-1:0] burst_first_i,
    input  logic            [  Streams-1:0][EntryIndexWidth-1:0] burst_last_i,
    input  logic            [SlotWidth-1:0]                      burst_slot_i,
    input  hop_t                                                 burst_hop_i,
    // Read port
           gna_rd_if.client                                      rd,
    // Blocks whose every beat has returned, per stream
    output logic            [  Streams-1:0]                      ready_valid_o,
    input  logic            [  Streams-1:0]                      ready_pop_i,
    output logic            [  Streams-1:0][     BlockWidth-1:0] ready_block_o,
    output logic            [  Streams-1:0][      SlotWidth-1:0] ready_slot_o,
    output logic            [  Streams-1:0][EntryIndexWidth-1:0] ready_first_o,
    output logic            [  Streams-1:0][EntryIndexWidth-1:0] ready_last_o,
    // Blocks released by the extraction
    input  logic            [  Streams-1:0]                      release_i,
    input  logic            [  Streams-1:0][     BlockWidth-1:0] release_block_i,
    // Error response on a beat of a live record
    output logic                                                 error_o,
    output logic            [SlotWidth-1:0]                      error_slot_o,
    output logic                                                 idle_o
);

  localparam int unsigned BurstWidth = LineWidth + BurstBeatsWidth + 2 * EntryIndexWidth + SlotWidth
      + HopWidth;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned ReadyCountWidth = $clog2(TableDepth + 1);

  typedef struct packed {
    logic [LineWidth-1:0]       line;
    logic [BurstBeatsWidth-1:0] beats_m1;
    logic [EntryIndexWidth-1:0] first;
    logic [EntryIndexWidth-1:0] last;
    logic [SlotWidth-1:0]       slot;
    hop_t                       hop;
  } burst_t;

  // Burst queues
  burst_t [Streams-1:0] push_burst;
  burst_t [Streams-1:0] head_burst;
  logic [Streams-1:0] queue_empty;
  logic [Streams-1:0] queue_pop;
  logic [Streams-1:0][QueueCountWidth-1:0] unused_queue_count;

  // Block table
  // The table is indexed by the block number of a response tag, so it has every
  // entry that the tag's bits can name
  logic [Blocks-1:0] free_q;
  logic [TableDepth-1:0] stale_q;
  logic [TableDepth-1:0] kind_q;
  logic [SlotWidth-1:0] slot_q[TableDepth];
  logic [EntryIndexWidth-1:0] first_q[TableDepth];
  logic [EntryIndexWidth-1:0] last_q[TableDepth];
  logic [BurstBeatsWidth-1:0] beats_m1_q[TableDepth];
  logic [BurstBeatsWidth-1:0] returned_q[TableDepth];

  // Request register
  logic req_valid_q;
  logic load;
  logic pick;
  logic priority_q;
  logic any_free;
  logic [BlockWidth-1:0] free_block;
  burst_t picked;

  // Return stage
  logic rsp_valid_q;
  logic rsp_err_q;
  logic [BlockWidth-1:0] rsp_block_q;
  logic complete;
  logic drop;
  logic [Streams-1:0] ready_push;
  logic [Streams-1:0] ready_empty;
  logic [Streams-1:0] unused_ready_full;
  logic [Streams-1:0][ReadyCountWidth-1:0] unused_ready_count;
  logic [ReadTagWidth-1:0] unused_rsp_tag;
  logic [BeatIndexWidth-1:0] unused_rsp_beat;

  // Queue the bursts of each stream
  for (genvar s = 0; s < Streams; s++) begin : g_queue
    assign push_burst[s] = '{
            line: burst_line_i[s],
            beats_m1: burst_beats_m1_i[s],
            first: burst_first_i[s],
            last: burst_last_i[s],
            slot: burst_slot_i,
            hop: burst_hop_i
        };

    gna_fifo #(
        .Width(BurstWidth),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(clear_i),
        .push_i (burst_valid_i[s]),
        .wdata_i(push_burst[s]),
        .full_o (burst_full_o[s]),
        .pop_i  (queue_pop[s]),
        .rdata_o(head_burst[s]),
        .empty_o(queue_empty[s]),
        .count_o(unused_queue_count[s])
    );
  end

  // Pick the lowest free block
  always_comb begin
    free_block = '0;
    for (int b = Blocks - 1; b >= 0; b--) begin
      if (free_q[b]) begin
        free_block = BlockWidth'(b);
      end
    end
  end

  assign any_free = (free_q != '0);

  // Alternate between the streams when both wait
  assign pick = queue_empty[0] || (!queue_empty[1] && priority_q);
  assign picked = head_burst[pick];
  assign load = !clear_i && (!req_valid_q || rd.req_ready) && any_free && (queue_empty != '1);
  assign queue_pop[0] = load && !pick;
  assign queue_pop[1] = load && pick;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      priority_q <= 1'b0;
    end else if (load && (queue_empty == '0)) begin
      priority_q <= !pick;
    end
  end

  // Hold the request until it is taken. A stop withdraws it and frees its block.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
    end else if (rd.req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      rd.req_addr     <= {picked.line, {$clog2(BeatBytes) {1'b0}}};
      rd.req_beats_m1 <= ReqBeatsWidth'(picked.beats_m1);
      rd.req_tag      <= {picked.hop, (TagHopLsb - BlockWidth)'(0), free_block};
    end
  end

  // Keep the stop off the request, since it arrives late. The memory
  // interface drops a request taken in the first cycle of a stop.
  assign rd.req_valid = req_valid_q;

  // Count the beats of each block as they return
  assign unused_rsp_tag = rd.rsp_tag;
  assign unused_rsp_beat = rd.rsp_beat;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rd.rsp_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd.rsp_valid) begin
      rsp_block_q <= rd.rsp_tag[BlockWidth-1:0];
      rsp_err_q   <= rd.rsp_err;
    end
  end

  assign complete = rsp_valid_q && (returned_q[rsp_block_q] == beats_m1_q[rsp_block_q]);
  assign drop = stale_q[rsp_block_q] || clear_i;

  for (genvar s = 0; s < Streams; s++) begin : g_ready_push
    assign ready_push[s] = complete && !drop && (kind_q[rsp_block_q] == 1'(s));
  end

  assign error_o = rsp_valid_q && rsp_err_q && !drop;
  assign error_slot_o = slot_q[rsp_block_q];

  // Block table
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      for (int unsigned b = 0; b < TableDepth; b++) begin
        if (load && (free_block == BlockWidth'(b))) begin
          stale_q[b] <= 1'b0;
        end
        if (clear_i) begin
          stale_q[b] <= 1'b1;
        end
      end
    end
  end

  // Free a block when its extraction ends, or at a stop. The memory interface
  // drops the returns of a stopped batch, so no beat is still due.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      for (int unsigned b = 0; b < Blocks; b++) begin
        if (load && (free_block == BlockWidth'(b))) begin
          free_q[b] <= 1'b0;
        end
        if (complete && drop && (rsp_block_q == BlockWidth'(b))) begin
          free_q[b] <= 1'b1;
        end
        for (int unsigned s = 0; s < Streams; s++) begin
          if (release_i[s] && (release_block_i[s] == BlockWidth'(b))) begin
            free_q[b] <= 1'b1;
          end
        end
        if (clear_i) begin
          free_q[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < TableDepth; b++) begin
      if (load && (free_block == BlockWidth'(b))) begin
        kind_q[b]     <= pick;
        slot_q[b]     <= picked.slot;
        first_q[b]    <= picked.first;
        last_q[b]     <= picked.last;
        beats_m1_q[b] <= picked.beats_m1;
        returned_q[b] <= '0;
      end else if (rsp_valid_q && (rsp_block_q == BlockWidth'(b))) begin
        returned_q[b] <= returned_q[b] + 1'b1;
      end
    end
  end

  // Queue complete blocks for the extraction of their stream
  for (genvar s = 0; s < Streams; s++) begin : g_ready
    gna_fifo #(
        .Width(BlockWidth),
        .Depth(TableDepth)
    ) u_ready (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(clear_i),
        .push_i (ready_push[s]),
        .wdata_i(rsp_block_q),
        .full_o (unused_ready_full[s]),
        .pop_i  (ready_pop_i[s]),
        .rdata_o(ready_block_o[s]),
        .empty_o(ready_empty[s]),
        .count_o(unused_ready_count[s])
    );

    assign ready_valid_o[s] = !ready_empty[s];
    assign ready_slot_o[s]  = slot_q[ready_block_o[s]];
    assign ready_first_o[s] = first_q[ready_block_o[s]];
    assign ready_last_o[s]  = last_q[ready_block_o[s]];
  end

  assign idle_o = (free_q == '1) && !req_valid_q && (queue_empty == '1) && (ready_empty == '1)
      && !rsp_valid_q;

endmodule
