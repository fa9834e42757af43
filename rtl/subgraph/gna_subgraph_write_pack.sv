// Subgraph write unit, entry queue and beat assembly of one stream

module gna_subgraph_write_pack
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
#(
    // Bytes of one entry of the stream's arrays (4 or 1)
    parameter  int unsigned EntryBytes     = 4,
    parameter  int unsigned QueueDepth     = 16,
    localparam int unsigned CountWidth     = $clog2(QueueDepth + 1),
    localparam int unsigned BeatAddrWidth  = AddrWidth - $clog2(BeatBytes),
    localparam int unsigned BeatCountWidth = $clog2(BeatBytes + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    // Entries from the result decoder
    input  logic                       push_i,
    input  logic                       close_i,
    input  logic                       open_i,
    input  logic                       has_value_i,
    input  hop_t                       hop_i,
    input  logic  [              31:0] value_i,
    output logic                       full_o,
    output logic  [    CountWidth-1:0] count_o,
    // Array base address by hop
    input  addr_t [         MaxHops:0] base_i,
    // Assembled beat, taken into the beat buffer on grant
    output logic                       beat_valid_o,
    output beat_t                      beat_data_o,
    output logic  [ BeatAddrWidth-1:0] beat_addr_o,
    output logic  [BeatCountWidth-1:0] beat_bytes_o,
    output logic                       beat_last_o,
    // Hop of the beat's first entry
    output hop_t                       beat_hop_o,
    input  logic                       grant_i,
    // The array ended on the last beat already buffered
    output logic                       mark_last_o,
    output logic                       empty_o
);

  localparam int unsigned LaneBits = 8 * EntryBytes;
  localparam int unsigned EntriesPerBeat = BeatBytes / EntryBytes;
  localparam int unsigned LaneWidth = $clog2(EntriesPerBeat);
  localparam int unsigned BeatOffsetWidth = $clog2(BeatBytes);

  typedef struct packed {
    logic        close;
    logic        open;
    logic        has_value;
    hop_t        hop;
    logic [31:0] value;
  } entry_t;

  entry_t                      push_entry;
  entry_t                      head;
  logic                        queue_empty;
  logic                        pop;

  logic                        closed_q;
  logic                        opened_q;
  logic                        waiting_q;
  logic                        waiting_last_q;
  logic   [BeatCountWidth-1:0] waiting_bytes_q;
  logic                        started_q;
  logic   [       LaneWidth:0] count_q;
  logic   [ BeatAddrWidth-1:0] beat_addr_q;
  beat_t                       beat_q;
  hop_t                        beat_hop_q;

  logic                        do_close;
  logic                        do_open;
  logic                        do_value;
  logic                        append;
  logic   [      LaneBits-1:0] append_value;

  // Queue the entries
  assign push_entry = '{
          close: close_i,
          open: open_i,
          has_value: has_value_i,
          hop: hop_i,
          value: value_i
      };

  gna_fifo #(
      .Width($bits(entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .wdata_i(push_entry),
      .full_o (full_o),
      .pop_i  (pop),
      .rdata_o(head),
      .empty_o(queue_empty),
      .count_o(count_o)
  );

  // Take one part of the head entry per cycle: close, then open, then value
  assign do_close = !queue_empty && !waiting_q && head.close && !closed_q;
  assign do_open = !queue_empty && !waiting_q && !do_close && head.open && !opened_q;
  assign do_value = !queue_empty && !waiting_q && !do_close && !do_open && head.has_value;
  assign append = do_open || do_value;
  assign append_value = do_value ? LaneBits'(head.value) : '0;

  always_comb begin
    pop = 1'b0;
    if (!queue_empty && !waiting_q) begin
      if (do_close) begin
        pop = !head.open && !head.has_value;
      end else if (do_open) begin
        pop = !head.has_value;
      end else begin
        pop = 1'b1;
      end
    end
  end

  assign mark_last_o = do_close && (count_q == '0) && started_q;

  // Assemble the beat
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      closed_q        <= 1'b0;
      opened_q        <= 1'b0;
      waiting_q       <= 1'b0;
      waiting_last_q  <= 1'b0;
      waiting_bytes_q <= '0;
      started_q       <= 1'b0;
      count_q         <= '0;
      beat_addr_q     <= '0;
    end else begin
      if (pop) begin
        closed_q <= 1'b0;
        opened_q <= 1'b0;
      end else if (do_close) begin
        closed_q <= 1'b1;
      end else if (do_open) begin
        opened_q <= 1'b1;
      end

      if (grant_i) begin
        waiting_q   <= 1'b0;
        beat_addr_q <= beat_addr_q + 1'b1;
      end

      if (do_close) begin
        started_q <= 1'b0;
        count_q   <= '0;
        if (count_q != '0) begin
          waiting_q       <= 1'b1;
          waiting_last_q  <= 1'b1;
          waiting_bytes_q <= BeatCountWidth'(count_q * EntryBytes);
        end
      end else if (append) begin
        started_q <= 1'b1;
        if (!started_q) begin
          beat_addr_q <= base_i[head.hop][AddrWidth-1:BeatOffsetWidth];
        end
        if (count_q == (LaneWidth + 1)'(EntriesPerBeat - 1)) begin
          count_q         <= '0;
          waiting_q       <= 1'b1;
          waiting_last_q  <= 1'b0;
          waiting_bytes_q <= BeatCountWidth'(BeatBytes);
        end else begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  // Entry lanes of the beat hold no control state
  always_ff @(posedge clk_i) begin
    if (append) begin
      beat_q[count_q[LaneWidth-1:0]*LaneBits+:LaneBits] <= append_value;
    end
    if (append && (count_q == '0)) begin
      beat_hop_q <= head.hop;
    end
  end

  assign beat_valid_o = waiting_q;
  assign beat_data_o = beat_q;
  assign beat_addr_o = beat_addr_q;
  assign beat_bytes_o = waiting_bytes_q;
  assign beat_last_o = waiting_last_q;
  assign beat_hop_o = beat_hop_q;
  assign empty_o = queue_empty && !waiting_q && (count_q == '0);

endmodule
