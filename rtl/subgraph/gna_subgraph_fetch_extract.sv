// Subgraph fetch extraction of one stream

module gna_subgraph_fetch_extract
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
#(
    // 32 for column indices, 8 for edge weights
    parameter int unsigned ValueWidth = 32,
    localparam int unsigned OffsetWidth = $clog2(BeatWidth / ValueWidth),
    localparam int unsigned SlotWidth = 5,
    localparam int unsigned EntryIndexWidth = $clog2(MaxFanout),
    localparam int unsigned RecordAddrWidth = SlotWidth + EntryIndexWidth,
    localparam int unsigned BurstBeatsWidth = 2,
    localparam int unsigned Blocks = 48,
    localparam int unsigned BlockWidth = $clog2(Blocks),
    localparam int unsigned BufferAddrWidth = BlockWidth + BurstBeatsWidth
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    // Next complete block
    input  logic                        block_valid_i,
    output logic                        block_pop_o,
    input  logic  [     BlockWidth-1:0] block_i,
    input  logic  [      SlotWidth-1:0] block_slot_i,
    input  logic  [EntryIndexWidth-1:0] block_first_i,
    input  logic  [EntryIndexWidth-1:0] block_last_i,
    // Return buffer read, shared with the other stream
    output logic                        buffer_req_o,
    input  logic                        buffer_grant_i,
    output logic  [BufferAddrWidth-1:0] buffer_addr_o,
    input  beat_t                       buffer_data_i,
    // Beat and offset of each entry, read a cycle ahead
    output logic                        info_re_o,
    output logic  [RecordAddrWidth-1:0] info_addr_o,
    input  logic  [BurstBeatsWidth-1:0] info_beat_i,
    input  logic  [    OffsetWidth-1:0] info_offset_i,
    // Record writes
    output logic                        record_we_o,
    output logic  [RecordAddrWidth-1:0] record_addr_o,
    output logic  [     ValueWidth-1:0] record_data_o,
    // Block done and released
    output logic                        done_o,
    output logic  [      SlotWidth-1:0] done_slot_o,
    output logic  [     BlockWidth-1:0] done_block_o,
    output logic                        idle_o
);

  typedef enum logic [1:0] {
    StateIdle,
    StateFill,
    StateWalk,
    StateLoad
  } state_e;

  state_e state_q;
  state_e state_d;
  logic [BlockWidth-1:0] block_q;
  logic [SlotWidth-1:0] slot_q;
  logic [EntryIndexWidth-1:0] entry_q;
  logic [EntryIndexWidth-1:0] last_q;
  logic [BurstBeatsWidth-1:0] beat_q;
  logic [BurstBeatsWidth-1:0] beat_d;
  logic [EntryIndexWidth-1:0] entry_d;
  beat_t data_q;
  beat_t data;
  logic walking;
  logic take;
  logic start;
  logic match;
  logic finish;

  // The beat is read from the buffer in the cycle it arrives and from the copy after
  assign walking = (state_q == StateFill) || (state_q == StateWalk);
  assign data = (state_q == StateFill) ? buffer_data_i : data_q;
  assign match = walking && (info_beat_i == beat_q);
  assign finish = match && (entry_q == last_q);

  // Take the next block when idle or in the cycle that ends the last one
  assign take = (state_q == StateIdle) || finish;
  assign start = take && block_valid_i && buffer_grant_i && !clear_i;

  // Ask for the return buffer's port apart from the steps below, which read the
  // grant, so that the two streams' requests and grants form no loop
  always_comb begin
    if (take) begin
      buffer_req_o = block_valid_i;
    end else begin
      buffer_req_o = !match;
    end
  end

  // Step through the beats and entries of the block
  always_comb begin
    state_d = state_q;
    beat_d = beat_q;
    entry_d = entry_q;
    buffer_addr_o = {block_q, beat_q};
    info_re_o = 1'b0;
    info_addr_o = {slot_q, entry_q + 1'b1};
    if (take) begin
      buffer_addr_o = {block_i, BurstBeatsWidth'(0)};
      info_addr_o = {block_slot_i, block_first_i};
      state_d = StateIdle;
      if (start) begin
        info_re_o = 1'b1;
        beat_d = '0;
        entry_d = block_first_i;
        state_d = StateFill;
      end
    end else if (match) begin
      info_re_o = 1'b1;
      entry_d   = entry_q + 1'b1;
      state_d   = StateWalk;
    end else if (walking) begin
      buffer_addr_o = {block_q, info_beat_i};
      beat_d = info_beat_i;
      state_d = buffer_grant_i ? StateFill : StateLoad;
    end else begin
      if (buffer_grant_i) begin
        state_d = StateFill;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      state_q <= StateIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q  <= beat_d;
    entry_q <= entry_d;
    if (start) begin
      block_q <= block_i;
      slot_q  <= block_slot_i;
      last_q  <= block_last_i;
    end
    if (state_q == StateFill) begin
      data_q <= buffer_data_i;
    end
  end

  assign block_pop_o = start;

  // Write the entry's value
  assign record_we_o = match && !clear_i;
  assign record_addr_o = {slot_q, entry_q};
  assign record_data_o = data[info_offset_i*ValueWidth+:ValueWidth];

  assign done_o = finish && !clear_i;
  assign done_slot_o = slot_q;
  assign done_block_o = block_q;
  assign idle_o = (state_q == StateIdle);

endmodule
