// Subgraph performance counters

module gna_subgraph_cmd_counters
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
  import gna_subgraph_regs_pkg::*;
#(
    parameter int unsigned ClientWidth = 2
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  clear_i,
    input  logic                                  busy_i,
    input  logic                                  sweep_i,
    // A batch starts: the next read address of a client opens its span
    input  logic                                  start_i,
    input  logic                                  batch_done_i,
    input  logic                                  lookup_i,
    input  logic                                  stash_insert_i,
    // Memory events: addresses a cycle and beats three cycles after their transfer
    input  logic [$clog2(NumReadIds+1)-1:0]       ids_in_use_i,
    input  logic                                  rd_addr_valid_i,
    input  logic [         ClientWidth-1:0]       rd_addr_client_i,
    input  logic                                  rd_beat_valid_i,
    input  logic [         ClientWidth-1:0]       rd_beat_client_i,
    input  logic                                  wr_beat_valid_i,
    // Table results
    input  logic                                  fresh_i,
    input  logic                                  edge_i,
    input  hop_t                                  hop_i,
    output logic [       SgNumCounters-1:0][31:0] count_o
);

  localparam int unsigned IdCountWidth = $clog2(NumReadIds + 1);
  localparam int unsigned BeatDelay = 3;
  localparam int unsigned AddrDelay = 1;

  // Bring the span inputs to the time of the beat events
  logic [BeatDelay-1:0][IdCountWidth-1:0] ids_pipe_q;
  logic [BeatDelay-1:0] lookup_pipe_q;
  logic [BeatDelay-AddrDelay-1:0] addr_pipe_q;
  logic [BeatDelay-AddrDelay-1:0] arm_pipe_q;
  logic addr_client;

  assign addr_client = rd_addr_valid_i && (rd_addr_client_i != ClientWidth'(SgReaderDesc));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ids_pipe_q <= '0;
      lookup_pipe_q <= '0;
      addr_pipe_q <= '0;
      arm_pipe_q <= '0;
    end else begin
      ids_pipe_q <= {ids_pipe_q[BeatDelay-2:0], ids_in_use_i};
      lookup_pipe_q <= {lookup_pipe_q[BeatDelay-2:0], lookup_i};
      addr_pipe_q <= {addr_pipe_q[BeatDelay-AddrDelay-2:0], addr_client};
      arm_pipe_q <= {arm_pipe_q[BeatDelay-AddrDelay-2:0], start_i};
    end
  end

  // Register every event once more, since they arrive late from other units
  logic clear_q;
  logic busy_q;
  logic sweep_q;
  logic batch_done_q;
  logic lookup_q;
  logic stash_insert_q;
  logic [IdCountWidth-1:0] ids_q;
  logic span_lookup_q;
  logic span_addr_q;
  logic arm_q;
  logic rd_beat_q;
  logic [ClientWidth-1:0] rd_client_q;
  logic wr_beat_q;
  logic fresh_q;
  logic edge_q;
  hop_t hop_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
      busy_q <= 1'b0;
      sweep_q <= 1'b0;
      batch_done_q <= 1'b0;
      lookup_q <= 1'b0;
      stash_insert_q <= 1'b0;
      ids_q <= '0;
      span_lookup_q <= 1'b0;
      span_addr_q <= 1'b0;
      arm_q <= 1'b0;
      rd_beat_q <= 1'b0;
      rd_client_q <= '0;
      wr_beat_q <= 1'b0;
      fresh_q <= 1'b0;
      edge_q <= 1'b0;
      hop_q <= '0;
    end else begin
      clear_q <= clear_i;
      busy_q <= busy_i;
      sweep_q <= sweep_i;
      batch_done_q <= batch_done_i;
      lookup_q <= lookup_i;
      stash_insert_q <= stash_insert_i;
      ids_q <= ids_pipe_q[BeatDelay-1];
      span_lookup_q <= lookup_pipe_q[BeatDelay-1];
      span_addr_q <= addr_pipe_q[BeatDelay-AddrDelay-1];
      arm_q <= arm_pipe_q[BeatDelay-AddrDelay-1];
      rd_beat_q <= rd_beat_valid_i;
      rd_client_q <= rd_beat_client_i;
      wr_beat_q <= wr_beat_valid_i;
      fresh_q <= fresh_i;
      edge_q <= edge_i;
      hop_q <= hop_i;
    end
  end

  // Span of a batch: its first client address opens it, and every client
  // beat commits the cycles counted since the last one. The cycles after the
  // last beat are never committed, since the span ends at that beat.
  localparam int unsigned SpanCounters = 4;
  localparam int unsigned SpanCycles = 0;
  localparam int unsigned SpanIdUse = 1;
  localparam int unsigned SpanLookups = 2;
  localparam int unsigned SpanLimitUse = 3;

  logic armed_q;
  logic open_q;
  logic span_open;
  logic span_start;
  logic client_beat;
  // Running sums of the span
  logic [SpanCounters-1:0][31:0] running_q;
  logic [SpanCounters-1:0][31:0] span_increment;
  logic [IdCountWidth-1:0] limit_use;

  assign span_start  = (armed_q || arm_q) && span_addr_q;
  assign span_open   = open_q || span_start;
  assign client_beat = rd_beat_q && (rd_client_q != ClientWidth'(SgReaderDesc));
  assign limit_use   = span_lookup_q ? IdCountWidth'(NumReadIds) : ids_q;

  always_comb begin
    span_increment = '0;
    span_increment[SpanCycles] = 32'd1;
    span_increment[SpanIdUse] = 32'(ids_q);
    span_increment[SpanLookups] = 32'(span_lookup_q);
    span_increment[SpanLimitUse] = 32'(limit_use);
  end

  // A clear drops the cycles not yet committed but keeps the span open
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      open_q  <= 1'b0;
    end else begin
      armed_q <= (armed_q || arm_q) && !span_addr_q;
      open_q  <= span_open;
    end
  end

  // Run each sum through the span and move the part up to the last beat into
  // the counter, two cycles later. Taking differences of the running sum
  // keeps every select behind the adders.
  logic commit_q;
  logic add_q;
  logic [SpanCounters-1:0][31:0] base_q;
  logic [SpanCounters-1:0][31:0] delta_q;
  logic [SpanCounters-1:0][31:0] span_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_q) begin
      commit_q <= 1'b0;
      add_q <= 1'b0;
      running_q <= '0;
      base_q <= '0;
      span_count_q <= '0;
    end else begin
      commit_q <= span_open && client_beat;
      add_q <= commit_q;
      for (int unsigned index = 0; index < SpanCounters; index++) begin
        if (span_open) begin
          running_q[index] <= running_q[index] + span_increment[index];
        end
        if (span_start || commit_q) begin
          base_q[index] <= running_q[index];
        end
        if (add_q) begin
          span_count_q[index] <= span_count_q[index] + delta_q[index];
        end
      end
    end
  end

  // The delta is added only a cycle after it is taken, so it needs no reset
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < SpanCounters; index++) begin
      if (commit_q) begin
        delta_q[index] <= running_q[index] - base_q[index];
      end
    end
  end

  // Increment of each other counter this cycle
  logic [SgNumCounters-1:0][31:0] increment;
  logic [31:0] read_bytes;

  assign read_bytes = rd_beat_q ? 32'(BeatBytes) : 32'd0;

  always_comb begin
    increment = '0;
    increment[SG_CNT_CYCLES] = 32'(busy_q);
    increment[SG_CNT_LOOKUPS] = 32'(lookup_q);
    increment[SG_CNT_RD_BYTES_DESC] =
        (rd_client_q == ClientWidth'(SgReaderDesc)) ? read_bytes : 32'd0;
    increment[SG_CNT_RD_BYTES_WALK] =
        (rd_client_q == ClientWidth'(SgReaderWalk)) ? read_bytes : 32'd0;
    increment[SG_CNT_RD_BYTES_FETCH] =
        (rd_client_q == ClientWidth'(SgReaderFetch)) ? read_bytes : 32'd0;
    increment[SG_CNT_WR_BYTES] = wr_beat_q ? 32'(BeatBytes) : 32'd0;
    increment[SG_CNT_BATCHES] = 32'(batch_done_q);
    increment[SG_CNT_LOCAL_IDS_0] = 32'(fresh_q && (hop_q == 2'd0));
    increment[SG_CNT_LOCAL_IDS_1] = 32'(fresh_q && (hop_q == 2'd1));
    increment[SG_CNT_LOCAL_IDS_2] = 32'(fresh_q && (hop_q == 2'd2));
    increment[SG_CNT_LOCAL_IDS_3] = 32'(fresh_q && (hop_q == 2'd3));
    increment[SG_CNT_EDGES_1] = 32'(edge_q && (hop_q == 2'd1));
    increment[SG_CNT_EDGES_2] = 32'(edge_q && (hop_q == 2'd2));
    increment[SG_CNT_EDGES_3] = 32'(edge_q && (hop_q == 2'd3));
    increment[SG_CNT_SWEEP_CYCLES] = 32'(sweep_q);
    increment[SG_CNT_STASH_INSERTS] = 32'(stash_insert_q);
  end

  logic [SgNumCounters-1:0][31:0] count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_q) begin
      count_q <= '0;
    end else begin
      for (int unsigned index = 0; index < SgNumCounters; index++) begin
        if (increment[index] != '0) begin
          count_q[index] <= count_q[index] + increment[index];
        end
      end
    end
  end

  // Read zero while the clear is in hand, the value every counter holds a
  // cycle later. The transfer after a CLEAR_COUNTERS write takes its read data
  // in this cycle.
  always_comb begin
    count_o = count_q;
    count_o[SG_CNT_SPAN_CYCLES] = span_count_q[SpanCycles];
    count_o[SG_CNT_ID_USE] = span_count_q[SpanIdUse];
    count_o[SG_CNT_SPAN_LOOKUPS] = span_count_q[SpanLookups];
    count_o[SG_CNT_LIMIT_USE] = span_count_q[SpanLimitUse];
    if (clear_q) begin
      count_o = '0;
    end
  end

endmodule
