// Subgraph fetch in-order retire

module gna_subgraph_fetch_retire
  import gna_pkg::*;
  import gna_subgraph_pkg::*;
#(
    localparam int unsigned SlotWidth = 5,
    localparam int unsigned SlotCount = 2 ** SlotWidth,
    localparam int unsigned EntryIndexWidth = $clog2(MaxFanout),
    localparam int unsigned RecordAddrWidth = SlotWidth + EntryIndexWidth,
    localparam int unsigned KindWidth = 2
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       clear_i,
    input  logic                                                       start_i,
    input  logic             [GraphCountWidth-1:0]                     vertex_count_i,
    input  logic                                                       weights_i,
    input  logic             [        MaxHops-1:0][EdgeCountWidth-1:0] edge_capacity_i,
    // Next row in table order
    input  logic                                                       row_valid_i,
    output logic                                                       row_pop_o,
    input  logic             [      KindWidth-1:0]                     row_kind_i,
    input  hop_t                                                       row_hop_i,
    input  logic             [               31:0]                     row_word_i,
    input  logic             [  PositionWidth-1:0]                     row_position_i,
    input  logic             [      SlotWidth-1:0]                     row_slot_i,
    input  logic             [    DegreeWidth-1:0]                     row_count_i,
    // Slots whose every entry is in
    input  logic             [      SlotCount-1:0]                     slot_ready_i,
    output logic                                                       retired_o,
    // Record reads
    output logic                                                       read_o,
    output logic             [RecordAddrWidth-1:0]                     read_addr_o,
    input  logic             [               31:0]                     read_position_i,
    input  logic             [               31:0]                     read_index_i,
    input  logic             [                7:0]                     read_weight_i,
           gna_sg_key_if.src                                           key,
    output logic                                                       idle_o
);

  localparam logic [KindWidth-1:0] KindSeed = 2'd0;
  localparam logic [KindWidth-1:0] KindRowPtr = 2'd1;
  localparam logic [KindWidth-1:0] KindRecord = 2'd3;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned EdgeIndexWidth = EdgeCountWidth + 1;

  typedef struct packed {
    logic                     has_key;
    global_id_t               key;
    logic                     row_last;
    hop_t                     hop;
    logic [7:0]               weight;
    logic [PositionWidth-1:0] position;
    data_err_e                data_err;
  } item_t;

  // Current row
  logic row_valid_q;
  logic [KindWidth-1:0] row_kind_q;
  hop_t row_hop_q;
  logic [31:0] row_word_q;
  logic [PositionWidth-1:0] row_position_q;
  logic [SlotWidth-1:0] row_slot_q;
  logic [EntryIndexWidth-1:0] row_last_entry_q;
  logic row_load;
  logic [SlotWidth-1:0] next_slot;
  logic ready_q;
  logic last_entry_q;

  // Issue stage
  logic [EntryIndexWidth-1:0] entry_q;
  logic is_record;
  logic is_last;
  logic go;
  logic room;
  logic [EdgeIndexWidth-1:0] edges_q;
  hop_t edge_hop_q;
  logic [EdgeIndexWidth-1:0] edge_index;
  logic [EdgeCountWidth-1:0] capacity;

  // Read stage
  logic read_valid_q;
  logic [KindWidth-1:0] read_kind_q;
  hop_t read_hop_q;
  logic [31:0] read_word_q;
  logic [PositionWidth-1:0] read_row_position_q;
  logic read_last_q;
  logic read_over_q;
  logic [31:0] value;
  logic in_range;
  item_t item;
  item_t out_item;
  logic out_empty;
  logic unused_out_full;
  logic [OutCountWidth-1:0] out_count;

  // Hold the head row in registers, away from the queue's read mux. Keep the
  // stop off the pop and the issue below, since it arrives late and would reach
  // every load enable. The stop flushes the queues and clears the valid bits,
  // so what they load in its cycle is never used.
  assign row_load  = !row_valid_q || (go && is_last);
  assign row_pop_o = row_load && row_valid_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      row_valid_q <= 1'b0;
    end else if (row_load) begin
      row_valid_q <= row_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_pop_o) begin
      row_kind_q       <= row_kind_i;
      row_hop_q        <= row_hop_i;
      row_word_q       <= row_word_i;
      row_position_q   <= row_position_i;
      row_slot_q       <= row_slot_i;
      row_last_entry_q <= EntryIndexWidth'(row_count_i - 1'b1);
    end
  end

  // Issue one entry or row when its slot is complete and the output has room
  assign is_record = (row_kind_q == KindRecord);
  assign is_last = !is_record || last_entry_q;
  assign room = (OutCountWidth'(out_count) + OutCountWidth'(read_valid_q)) < OutCountWidth'(OutDepth);
  assign go = row_valid_q && room && (!is_record || ready_q);

  // Register the slot's readiness, taken in the cycle that the row loads. A row enters the
  // queue only after its last burst is counted, so the value is never early.
  assign next_slot = row_load ? row_slot_i : row_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= slot_ready_i[next_slot];
    end
  end
  assign retired_o = go && is_record && is_last;
  assign read_o = go && is_record;
  assign read_addr_o = {row_slot_q, entry_q};

  // Keep the entry's last flag in a register, ahead of the row's load enables
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      entry_q <= '0;
      last_entry_q <= 1'b0;
    end else if (row_pop_o) begin
      entry_q <= '0;
      last_entry_q <= (row_count_i == DegreeWidth'(1));
    end else if (go && !is_last) begin
      entry_q <= entry_q + 1'b1;
      last_entry_q <= (entry_q + 1'b1 == row_last_entry_q);
    end
  end

  // Count the sampled edges of the hop against its capacity. Every row moves the count's
  // hop, so the seeds of a batch restart it even without the start.
  assign edge_index = (row_hop_q == edge_hop_q) ? edges_q : '0;
  always_comb begin
    capacity = '0;
    for (int unsigned h = 1; h <= MaxHops; h++) begin
      if (row_hop_q == HopWidth'(h)) begin
        capacity = edge_capacity_i[h-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || start_i) begin
      edges_q    <= '0;
      edge_hop_q <= '0;
    end else if (go) begin
      edges_q    <= edge_index + EdgeIndexWidth'(is_record);
      edge_hop_q <= row_hop_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go) begin
      read_kind_q         <= row_kind_q;
      read_hop_q          <= row_hop_q;
      read_word_q         <= row_word_q;
      read_row_position_q <= row_position_q;
      read_last_q         <= is_last;
      read_over_q         <= edge_index >= EdgeIndexWidth'(capacity);
    end
  end

  // Check the seed or column index and form the item
  assign value = (read_kind_q == KindRecord) ? read_index_i : read_word_q;
  assign in_range = (value < 32'(vertex_count_i));

  always_comb begin
    item = '{
        has_key: 1'b0,
        key: value[GlobalIdWidth-1:0],
        row_last: read_last_q,
        hop: read_hop_q,
        weight: '0,
        position: read_row_position_q,
        data_err: DataOk
    };
    unique case (read_kind_q)
      KindSeed: begin
        item.has_key  = in_range;
        item.data_err = in_range ? DataOk : DataRange;
      end
      KindRowPtr: begin
        item.data_err = DataRowPtr;
      end
      KindRecord: begin
        item.has_key  = in_range;
        item.position = read_position_i;
        item.weight   = weights_i ? read_weight_i : '0;
        if (!in_range) begin
          item.data_err = DataRange;
        end else if (read_over_q) begin
          item.data_err = DataEdgeCap;
        end
      end
      default: begin
      end
    endcase
  end

  // Present items through a short queue
  gna_fifo #(
      .Width($bits(item_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(clear_i),
      .push_i (read_valid_q),
      .wdata_i(item),
      .full_o (unused_out_full),
      .pop_i  (key.valid && key.ready),
      .rdata_o(out_item),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  // Keep the stop off the key, since it arrives late. The table drops a key
  // taken in the first cycle of a stop.
  assign key.valid = !out_empty;
  assign key.has_key = out_item.has_key;
  assign key.key = out_item.key;
  assign key.row_last = out_item.row_last;
  assign key.hop = out_item.hop;
  assign key.weight = out_item.weight;
  assign key.position = out_item.position;
  assign key.data_err = out_item.data_err;

  assign idle_o = !row_valid_q && !read_valid_q && out_empty;

endmodule
